// =============================================================================
// dbs_model_dpi.svh
// DPI-C imports of the reference model
// =============================================================================

`ifndef DBS_MODEL_DPI_SVH
`define DBS_MODEL_DPI_SVH

// -----------------------------------------------------------------------------
// Codes
// -----------------------------------------------------------------------------
// Every includer gets the whole set of codes and uses only a few of them
/* verilator lint_off UNUSEDPARAM */
localparam int DBS_MODEL_OK = 0;
localparam int DBS_MODEL_ERR_ARGUMENT = 1;
localparam int DBS_MODEL_ERR_MEMORY = 2;
localparam int DBS_MODEL_ERR_TRUNCATED = 3;
localparam int DBS_MODEL_ERR_MAGIC = 4;
localparam int DBS_MODEL_ERR_HEADER = 5;
localparam int DBS_MODEL_ERR_BLOCK_HEADER = 6;
localparam int DBS_MODEL_ERR_SUBSTREAM = 7;
localparam int DBS_MODEL_ERR_TOKEN = 8;
localparam int DBS_MODEL_ERR_PRIMARY = 9;
localparam int DBS_MODEL_ERR_TRANSFORM = 10;
localparam int DBS_MODEL_ERR_CRC = 11;
localparam int DBS_MODEL_ERR_END_MARKER = 12;
localparam int DBS_MODEL_ERR_TRAILING = 13;

// Input kinds of dbs_model_dpi_generate
localparam int DBS_MODEL_FILL_TEXT = 0;
localparam int DBS_MODEL_FILL_LOG = 1;
localparam int DBS_MODEL_FILL_RANDOM = 2;
localparam int DBS_MODEL_FILL_CONSTANT = 3;
localparam int DBS_MODEL_FILL_PERIODIC = 4;
/* verilator lint_on UNUSEDPARAM */

// -----------------------------------------------------------------------------
// Handle and input buffer
// -----------------------------------------------------------------------------
import "DPI-C" function chandle dbs_model_dpi_new();
import "DPI-C" function void dbs_model_dpi_delete(input chandle handle);
import "DPI-C" function int dbs_model_dpi_set_length(
  input chandle          handle,
  input longint unsigned length
);
import "DPI-C" function longint unsigned dbs_model_dpi_length(input chandle handle);
import "DPI-C" function void dbs_model_dpi_put(
  input chandle          handle,
  input longint unsigned offset,
  input byte unsigned    value
);
import "DPI-C" function byte unsigned dbs_model_dpi_get(
  input chandle          handle,
  input longint unsigned offset
);

// Text and log come from the team's generator, periodic data repeats
// 1 + seed % 251 bytes, and constant data is the byte seed % 256
import "DPI-C" function int dbs_model_dpi_generate(
  input chandle          handle,
  input int              kind,
  input longint unsigned seed,
  input longint unsigned length
);

// Bulk copies between the input buffer and the AXI memory model
import "DPI-C" function int dbs_model_dpi_load_mem(
  input chandle          handle,
  input chandle          mem,
  input longint unsigned addr,
  input longint unsigned length
);
import "DPI-C" function int dbs_model_dpi_store_mem(
  input chandle          handle,
  input chandle          mem,
  input longint unsigned addr
);

// -----------------------------------------------------------------------------
// Expected stream of a job
// -----------------------------------------------------------------------------
import "DPI-C" function int dbs_model_dpi_compress(
  input chandle handle,
  input int     order,
  input int     block_code,
  input int     second_chance
);
import "DPI-C" function longint unsigned dbs_model_dpi_stream_length(input chandle handle);
import "DPI-C" function byte unsigned dbs_model_dpi_stream_byte(
  input chandle          handle,
  input longint unsigned offset
);

// First differing offset of the stream in memory, -1 when equal, -2 when the
// memory model is not linked
import "DPI-C" function longint dbs_model_dpi_compare_mem(
  input chandle          handle,
  input chandle          mem,
  input longint unsigned addr
);

import "DPI-C" function int unsigned dbs_model_dpi_block_count(input chandle handle);
import "DPI-C" function int unsigned dbs_model_dpi_block_length(
  input chandle      handle,
  input int unsigned block
);
import "DPI-C" function int unsigned dbs_model_dpi_block_primary(
  input chandle      handle,
  input int unsigned block
);
import "DPI-C" function int unsigned dbs_model_dpi_block_crc(
  input chandle      handle,
  input int unsigned block
);
import "DPI-C" function longint unsigned dbs_model_dpi_block_offset(
  input chandle      handle,
  input int unsigned block
);

// -----------------------------------------------------------------------------
// Lane statistics of a block
// -----------------------------------------------------------------------------
import "DPI-C" function int unsigned dbs_model_dpi_lane_bytes(
  input chandle      handle,
  input int unsigned block,
  input int          lane
);
import "DPI-C" function int unsigned dbs_model_dpi_lane_tokens(
  input chandle      handle,
  input int unsigned block,
  input int          lane
);
import "DPI-C" function longint unsigned dbs_model_dpi_lane_decisions(
  input chandle      handle,
  input int unsigned block,
  input int          lane
);
import "DPI-C" function int unsigned dbs_model_dpi_lane_resets(
  input chandle      handle,
  input int unsigned block,
  input int          lane
);

// Index of the token after which a reset fired
import "DPI-C" function int unsigned dbs_model_dpi_lane_reset_token(
  input chandle      handle,
  input int unsigned block,
  input int          lane,
  input int unsigned index
);
import "DPI-C" function int unsigned dbs_model_dpi_lane_carries(
  input chandle      handle,
  input int unsigned block,
  input int          lane
);

// -----------------------------------------------------------------------------
// Decoding a stream from memory
// -----------------------------------------------------------------------------
import "DPI-C" function int dbs_model_dpi_decode_mem(
  input chandle          handle,
  input chandle          mem,
  input longint unsigned addr,
  input longint unsigned length
);
import "DPI-C" function longint unsigned dbs_model_dpi_decoded_length(input chandle handle);
import "DPI-C" function int unsigned dbs_model_dpi_bad_block(input chandle handle);

// First offset where the decoded bytes differ from the input buffer, -1 when
// they are equal
import "DPI-C" function longint dbs_model_dpi_decoded_mismatch(input chandle handle);
import "DPI-C" function string dbs_model_dpi_status_name(input int status);

// -----------------------------------------------------------------------------
// Transform and lane coder of one block
// -----------------------------------------------------------------------------
import "DPI-C" function int dbs_model_dpi_transform(
  input chandle handle,
  input int     order
);
import "DPI-C" function int unsigned dbs_model_dpi_primary(input chandle handle);
import "DPI-C" function int unsigned dbs_model_dpi_crc(input chandle handle);

// Byte of the array written by pass m, at offset t * s(m) + j; pass 0 is L
import "DPI-C" function byte unsigned dbs_model_dpi_pass_byte(
  input chandle          handle,
  input int              pass,
  input longint unsigned offset
);
import "DPI-C" function longint dbs_model_dpi_compare_pass_mem(
  input chandle          handle,
  input chandle          mem,
  input int              pass,
  input longint unsigned addr
);

// The input buffer holds the L symbols of one quarter. The substream is read
// with the stream functions and its statistics as block 0, lane 0.
import "DPI-C" function int dbs_model_dpi_encode_lane(
  input chandle handle,
  input int     second_chance
);

// -----------------------------------------------------------------------------
// Formulas
// -----------------------------------------------------------------------------
import "DPI-C" function longint unsigned dbs_model_dpi_sort_cycles(
  input int unsigned n,
  input int          order
);
import "DPI-C" function int unsigned dbs_model_dpi_quarter_start(
  input int unsigned n,
  input int          q
);
import "DPI-C" function int unsigned dbs_model_dpi_crc32c(
  input chandle          handle,
  input longint unsigned offset,
  input longint unsigned length
);

`endif
