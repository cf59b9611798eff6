// =============================================================================
// dbs_pkg.sv
// Shared types, widths and unit interfaces
// =============================================================================

package dbs_pkg;

  // ---------------------------------------------------------------------------
  // Bus and block widths
  // ---------------------------------------------------------------------------
  localparam int unsigned ADDR_W         = 48;
  localparam int unsigned DATA_W         = 256;
  localparam int unsigned STRB_W         = DATA_W / 8;
  localparam int unsigned BEAT_BYTES     = DATA_W / 8;
  localparam int unsigned BEAT_SHIFT     = 5;
  localparam int unsigned LINE_BYTES     = 128;
  localparam int unsigned LINE_SHIFT     = 7;
  localparam int unsigned LINE_BEATS     = LINE_BYTES / BEAT_BYTES;
  localparam int unsigned RD_BURST_BYTES = 512;
  localparam int unsigned RD_BURST_BEATS = RD_BURST_BYTES / BEAT_BYTES;
  localparam int unsigned PAGE_SHIFT     = 12;

  localparam int unsigned LEN_W          = 32;
  localparam int unsigned BLK_W          = 25;
  localparam int unsigned POS_W          = 24;
  localparam int unsigned ORDER_W        = 4;
  localparam int unsigned BCODE_W        = 4;
  localparam int unsigned CYCLE_W        = 32;
  localparam int unsigned CRC_W          = 32;

  localparam int unsigned MIN_ORDER      = 1;
  localparam int unsigned MAX_ORDER      = 8;
  localparam int unsigned MAX_BLOCK_CODE = 14;
  localparam int unsigned MIN_BLOCK_SHIFT = 10;

  // ---------------------------------------------------------------------------
  // Engine structure
  // ---------------------------------------------------------------------------
  localparam int unsigned LANES          = 4;
  localparam int unsigned LANE_W         = 2;
  localparam int unsigned BUCKETS        = 256;
  localparam int unsigned SYM_W          = 8;
  localparam int unsigned HIST_W         = 24;
  localparam int unsigned PTR_W          = 32;
  localparam int unsigned FLUSH_LINES    = 256;

  // Job contexts: a job's context is its ring index modulo JOBS
  localparam int unsigned JOBS           = 4;
  localparam int unsigned JOB_W          = 2;
  localparam int unsigned RING_ENTRIES   = 64;
  localparam int unsigned RING_W         = 6;
  localparam int unsigned RING_IDX_W     = 16;
  localparam int unsigned DESC_BYTES     = 32;
  localparam int unsigned CMPL_BYTES     = 16;

  // ---------------------------------------------------------------------------
  // Memory master streams
  // ---------------------------------------------------------------------------
  localparam int unsigned RD_STREAMS     = 10;
  localparam int unsigned WR_STREAMS     = 10;
  localparam int unsigned STREAM_W       = 4;

  localparam int unsigned RD_SORT0       = 0;
  localparam int unsigned RD_CODE0       = 4;
  localparam int unsigned RD_COPY        = 8;
  localparam int unsigned RD_DESC        = 9;

  localparam int unsigned WR_SORT0       = 0;
  localparam int unsigned WR_CODE0       = 4;
  localparam int unsigned WR_WRITER      = 8;
  localparam int unsigned WR_CMPL        = 9;

  localparam int unsigned RD_SLOTS       = 31;
  localparam int unsigned MAX_RD_OUT     = 16;
  localparam int unsigned MAX_WR_OUT     = 64;
  localparam int unsigned WR_CNT_W       = 7;

  // Read buffer slots per stream
  localparam int unsigned RD_QUOTA_SORT  = 5;
  localparam int unsigned RD_QUOTA_CODE  = 2;
  localparam int unsigned RD_QUOTA_COPY  = 2;
  localparam int unsigned RD_QUOTA_DESC  = 1;

  // ---------------------------------------------------------------------------
  // Codes
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RESP_OKAY   = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } axi_resp_e;

  typedef enum logic [7:0] {
    STATUS_OK        = 8'd0,
    STATUS_INVALID   = 8'd1,
    STATUS_MEM_ERROR = 8'd2,
    STATUS_OVERFLOW  = 8'd3,
    STATUS_ABORTED   = 8'd4
  } status_e;

  // Flag bits of the descriptor byte 26
  localparam int unsigned OPT_MTF_SC     = 0;
  localparam int unsigned OPT_IRQ        = 1;

  // ---------------------------------------------------------------------------
  // Memory master client interfaces
  // ---------------------------------------------------------------------------

  // Stream read: len bytes from addr, any alignment
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0]  len;
    logic [JOB_W-1:0]  job;
  } rd_req_t;

  // Read beat as it lies in memory; keep marks the requested bytes
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] keep;
    logic              last;
    logic              err;
  } rd_data_t;

  // Write burst inside one 128-byte window; addr is beat aligned
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [1:0]        beats_m1;
    logic [JOB_W-1:0]  job;
  } wr_cmd_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } wr_data_t;

  typedef struct packed {
    logic [JOB_W-1:0]    job;
    logic [STREAM_W-1:0] stream;
    logic [ADDR_W-1:0]   addr;
    logic [1:0]          resp;
    logic                is_write;
  } mem_err_t;

  // ---------------------------------------------------------------------------
  // Jobs and completions
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ADDR_W-1:0]  src;
    logic [ADDR_W-1:0]  dst;
    logic [LEN_W-1:0]   length;
    logic [LEN_W-1:0]   capacity;
    logic [ORDER_W-1:0] order;
    logic [BCODE_W-1:0] block_code;
    logic               mtf_sc;
    logic               irq;
    logic [31:0]        tag;
  } desc_t;

  // Job handed from the queue to the scheduler in ring order
  typedef struct packed {
    desc_t            desc;
    logic [RING_W-1:0] index;
    logic [JOB_W-1:0] job;
    status_e          pre_status;
  } job_t;

  // Completion handed from the scheduler to the queue in ring order
  typedef struct packed {
    logic [RING_W-1:0] index;
    logic [31:0]      tag;
    logic             irq;
    status_e          status;
    logic [LEN_W-1:0] out_len;
  } cmpl_t;

  // ---------------------------------------------------------------------------
  // Sort engine
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ADDR_W-1:0]  src;
    logic [BLK_W-1:0]   n;
    logic [ORDER_W-1:0] order;
    logic [ADDR_W-1:0]  array_a;
    logic [ADDR_W-1:0]  array_b;
    logic [ADDR_W-1:0]  l_buf;
    logic [JOB_W-1:0]   job;
  } sort_cmd_t;

  typedef struct packed {
    logic [CRC_W-1:0]   crc;
    logic [POS_W-1:0]   primary;
    logic [CYCLE_W-1:0] cycles;
    logic               stopped;
  } sort_res_t;

  // ---------------------------------------------------------------------------
  // Coding lanes
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ADDR_W-1:0] l_addr;
    logic [BLK_W-1:0]  count;
    logic              mtf_sc;
    logic [ADDR_W-1:0] out_addr;
    logic [LEN_W-1:0]  out_limit;
    logic [JOB_W-1:0]  job;
  } code_cmd_t;

  typedef struct packed {
    logic [LEN_W-1:0]   length;
    logic [CYCLE_W-1:0] cycles;
    logic               overflow;
    logic               stopped;
  } code_res_t;

  // ---------------------------------------------------------------------------
  // Block record, latched when a block is sorted
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [JOB_W-1:0]   job;
    logic [BLK_W-1:0]   n;
    logic [ORDER_W-1:0] order;
    logic               mtf_sc;
    logic [CRC_W-1:0]   crc;
    logic [POS_W-1:0]   primary;
    logic               last;
  } block_rec_t;

  // ---------------------------------------------------------------------------
  // Stream writer commands
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    WCMD_STREAM_HDR = 2'd0,
    WCMD_BLOCK      = 2'd1,
    WCMD_END        = 2'd2
  } wcmd_kind_e;

  // The block command copies substreams 1 to 3 from copy_src (stride
  // copy_stride) to addr + BLOCK_HDR_BYTES + sub_len[0], then writes the header
  typedef struct packed {
    wcmd_kind_e                  kind;
    logic [JOB_W-1:0]            job;
    logic [ADDR_W-1:0]           addr;
    logic [LEN_W-1:0]            job_len;
    logic [ORDER_W-1:0]          order;
    logic [BCODE_W-1:0]          block_code;
    logic                        mtf_sc;
    block_rec_t                  rec;
    logic [LANES-1:0][LEN_W-1:0] sub_len;
    logic [ADDR_W-1:0]           copy_src;
    logic [LEN_W-1:0]            copy_stride;
    logic [LEN_W-1:0]            block_count;
  } writer_cmd_t;

  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic             stopped;
  } writer_res_t;

  // ---------------------------------------------------------------------------
  // Register file to job queue
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  enable;
    logic                  halt;
    logic                  halt_abort;
    logic [ADDR_W-1:0]     dq_base;
    logic [ADDR_W-1:0]     cq_base;
    logic [RING_IDX_W-1:0] dq_prod;
    logic [RING_IDX_W-1:0] cq_cons;
    logic [ADDR_W-1:0]     scratch_base;
    logic [LEN_W-1:0]      scratch_size;
    logic [BCODE_W-1:0]    scratch_block;
  } csr_cfg_t;

  typedef struct packed {
    logic [RING_IDX_W-1:0] dq_cons;
    logic [RING_IDX_W-1:0] cq_prod;
    logic                  idle;
    logic                  fatal;
    logic [RING_IDX_W-1:0] err_index;
    logic [ADDR_W-1:0]     err_addr;
    logic [1:0]            err_resp;
    logic                  err_is_write;
    logic [CYCLE_W-1:0]    sort_cycles;
    logic [CYCLE_W-1:0]    code_cycles;
  } csr_status_t;

  // Interrupt status bits
  localparam int unsigned IRQ_DONE       = 0;
  localparam int unsigned IRQ_ERROR      = 1;
  localparam int unsigned IRQ_FATAL      = 2;
  localparam int unsigned IRQ_PROD_ERR   = 3;
  localparam int unsigned IRQ_IDLE       = 4;
  localparam int unsigned IRQ_BITS       = 5;

  // ---------------------------------------------------------------------------
  // Container
  // ---------------------------------------------------------------------------
  localparam logic [31:0] STREAM_MAGIC   = 32'h4353_4244;
  localparam logic [7:0]  STREAM_VERSION = 8'd1;
  localparam int unsigned STREAM_HDR_BYTES = 16;
  localparam int unsigned BLOCK_HDR_BYTES  = 32;
  localparam int unsigned END_MARK_BYTES   = 8;

  // ---------------------------------------------------------------------------
  // Functions
  // ---------------------------------------------------------------------------

  // First slot of lane quarter q: min(q * ceil(n / 4), n)
  function automatic logic [BLK_W-1:0] quarter_start(input logic [BLK_W-1:0] n,
                                                     input logic [2:0] q);
    logic [BLK_W-1:0] part;
    logic [BLK_W+1:0] start;
    part  = BLK_W'((n + BLK_W'(3)) >> 2);
    start = (BLK_W + 2)'(part) * (BLK_W + 2)'(q);
    return (start > (BLK_W + 2)'(n)) ? n : start[BLK_W-1:0];
  endfunction

  // Record bytes written by the pass on key byte m
  function automatic logic [3:0] record_bytes(input logic [2:0] m);
    if (m >= 3'd4) begin
      return 4'd8;
    end
    if (m >= 3'd2) begin
      return 4'd4;
    end
    if (m == 3'd1) begin
      return 4'd2;
    end
    return 4'd1;
  endfunction

endpackage
