// =============================================================================
// dbs_crc32c.sv
// CRC-32C over up to BYTES bytes per cycle
// =============================================================================

module dbs_crc32c #(
    parameter  int BYTES   = 4,
    localparam int COUNT_W = $clog2(BYTES + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic               i_valid,
    input  logic [8*BYTES-1:0] i_data,
    input  logic [COUNT_W-1:0] i_count,
    output logic [       31:0] o_crc
);

  localparam logic [31:0] POLY = 32'h82F6_3B78;

  // ---------------------------------------------------------------------------
  // Update matrices
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] shift_bytes(input logic [31:0] value, input int count);
    logic [31:0] shifted;
    shifted = value;
    for (int step = 0; step < 8 * count; step++) begin
      shifted = shifted[0] ? ((shifted >> 1) ^ POLY) : (shifted >> 1);
    end
    return shifted;
  endfunction

  // Row j of a matrix selects the input bits that XOR into CRC bit j.
  function automatic logic [31:0][31:0] state_rows(input int count);
    logic [31:0][31:0] rows;
    logic [31:0] column;
    for (int in_bit = 0; in_bit < 32; in_bit++) begin
      column = shift_bytes(32'd1 << in_bit, count);
      for (int out_bit = 0; out_bit < 32; out_bit++) begin
        rows[out_bit][in_bit] = column[out_bit];
      end
    end
    return rows;
  endfunction

  // Data byte m of a full update is shifted by BYTES - m bytes.
  function automatic logic [31:0][8*BYTES-1:0] data_rows();
    logic [31:0][8*BYTES-1:0] rows;
    logic [31:0] column;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      column = 32'd1 << bit_index;
      for (int byte_index = BYTES - 1; byte_index >= 0; byte_index--) begin
        column = shift_bytes(column, 1);
        for (int out_bit = 0; out_bit < 32; out_bit++) begin
          rows[out_bit][8*byte_index+bit_index] = column[out_bit];
        end
      end
    end
    return rows;
  endfunction

  localparam logic [31:0][8*BYTES-1:0] DATA_ROW = data_rows();

  // ---------------------------------------------------------------------------
  // XOR trees
  // ---------------------------------------------------------------------------

  logic [       31:0] crc_r;
  logic [       31:0] crc_base;
  logic [       31:0] state_step   [BYTES];
  logic [8*BYTES-1:0] data_aligned;
  logic [       31:0] data_term;
  logic [       31:0] crc_nxt;

  assign crc_base = i_clear ? '1 : crc_r;

  for (genvar count = 1; count <= BYTES; count++) begin : g_count
    localparam logic [31:0][31:0] STATE_ROW = state_rows(count);

    always_comb begin
      for (int out_bit = 0; out_bit < 32; out_bit++) begin
        state_step[count-1][out_bit] = ^(crc_base & STATE_ROW[out_bit]);
      end
    end
  end

  // Leading zero bytes leave a zero state unchanged, so a short update is a
  // full-width update of the data moved to the top byte lanes.
  always_comb begin
    data_aligned = '0;
    for (int count = 1; count <= BYTES; count++) begin
      if (i_count == COUNT_W'(count)) data_aligned = i_data << (8 * (BYTES - count));
    end
  end

  always_comb begin
    for (int out_bit = 0; out_bit < 32; out_bit++) begin
      data_term[out_bit] = ^(data_aligned & DATA_ROW[out_bit]);
    end
  end

  always_comb begin
    crc_nxt = crc_base;
    for (int count = 1; count <= BYTES; count++) begin
      if (i_count == COUNT_W'(count)) crc_nxt = state_step[count-1] ^ data_term;
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_r <= '1;
    end else if (i_valid) begin
      crc_r <= crc_nxt;
    end else if (i_clear) begin
      crc_r <= '1;
    end
  end

  assign o_crc = ~crc_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_count_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_count != '0));

  if (BYTES + 1 < 2 ** COUNT_W) begin : g_count_check
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid |-> (i_count <= COUNT_W'(BYTES)));
  end
`endif

endmodule
