// =============================================================================
// dbs_key_former.sv
// Pre-read and first-pass records of one lane
// =============================================================================

module dbs_key_former
  import dbs_pkg::*;
#(
    parameter  int LANE      = 0,
    parameter  int REC_BYTES = MAX_ORDER + 1,
    localparam int REC_W     = REC_BYTES * SYM_W,
    localparam int HEAD_W    = MAX_ORDER * SYM_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Block
    input logic [ ADDR_W-1:0] i_src,
    input logic [  BLK_W-1:0] i_n,
    input logic [ORDER_W-1:0] i_order,
    input logic [  BLK_W-1:0] i_quarter_first,
    input logic [  BLK_W-1:0] i_quarter_count,
    input logic [  JOB_W-1:0] i_job,
    input logic [  BLK_W-1:0] i_mark_slot,

    // Control
    input  logic             i_pre_start,
    input  logic             i_rec_start,
    input  logic             i_stop,
    output logic             o_pre_done,
    output logic             o_quiet,
    output logic [CRC_W-1:0] o_crc,

    // Block head for the wrap
    input  logic [HEAD_W-1:0] i_head,
    input  logic              i_head_valid,
    output logic [HEAD_W-1:0] o_head,
    output logic              o_head_valid,

    // Pre-read counts, one section per byte of a group
    output logic [LANES-1:0]            o_hist_valid,
    output logic [LANES-1:0][SYM_W-1:0] o_hist_bin,

    // Records
    output logic             o_rec_valid,
    input  logic             i_rec_ready,
    output logic [REC_W-1:0] o_rec,
    output logic             o_rec_mark,

    // Read stream
    output logic     o_rd_req_valid,
    input  logic     i_rd_req_ready,
    output rd_req_t  o_rd_req,
    input  logic     i_rd_data_valid,
    output logic     o_rd_data_ready,
    input  rd_data_t i_rd_data,
    output logic     o_rd_cancel,
    input  logic     i_rd_busy
);

  localparam int GROUP_BYTES = 4;
  localparam int GROUP_W = GROUP_BYTES * SYM_W;
  localparam int GROUPS = BEAT_BYTES / GROUP_BYTES;
  localparam int GROUP_IDX_W = $clog2(GROUPS);
  localparam int WRAP_W = 4;

  logic               start;
  logic               beat_valid_r;
  logic               rec_mode_r;
  logic               active_r;
  logic [ORDER_W-1:0] order_r;
  logic [  BLK_W-1:0] count_r;
  logic [ WRAP_W-1:0] wrap_len_r;
  logic [ WRAP_W-1:0] wrap_pos_r;
  logic               mem_done_r;
  logic [  BLK_W-1:0] next_offset_r;

  // ---------------------------------------------------------------------------
  // Window of the lane
  // ---------------------------------------------------------------------------
  logic [  BLK_W-1:0] block_rest_r;
  logic [  BLK_W-1:0] window_len_r;
  logic [  BLK_W-1:0] mem_len_r;
  logic [ WRAP_W-1:0] wrap_len_cfg_r;

  assign start = i_pre_start || i_rec_start;

  // These follow the block inputs one step per cycle, and the controller
  // starts the pre-read only after they have settled.
  always_ff @(posedge i_clk) begin
    block_rest_r   <= i_n - i_quarter_first;
    window_len_r   <= i_quarter_count + BLK_W'(i_order);
    mem_len_r      <= (window_len_r < block_rest_r) ? window_len_r : block_rest_r;
    wrap_len_cfg_r <= WRAP_W'(window_len_r - mem_len_r);
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      order_r    <= i_order;
      count_r    <= i_quarter_count;
      wrap_len_r <= wrap_len_cfg_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Read request
  // ---------------------------------------------------------------------------
  rd_req_t req;
  logic    stopping;
  logic    beat_done;
  logic    beat_ready;
  logic    load;

  assign req.addr = i_src + ADDR_W'(i_quarter_first);
  assign req.len  = LEN_W'(mem_len_r);
  assign req.job  = i_job;

  dbs_read_requester u_requester (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (start),
      .i_empty        (i_quarter_count == '0),
      .i_req          (req),
      .i_stop         (i_stop),
      .i_beat_ready   (beat_ready),
      .o_beat_load    (load),
      .o_stopping     (stopping),
      .o_quiet        (o_quiet),
      .o_rd_req_valid (o_rd_req_valid),
      .i_rd_req_ready (i_rd_req_ready),
      .o_rd_req       (o_rd_req),
      .i_rd_data_valid(i_rd_data_valid),
      .o_rd_data_ready(o_rd_data_ready),
      .i_rd_data_last (i_rd_data.last),
      .o_rd_cancel    (o_rd_cancel),
      .i_rd_busy      (i_rd_busy)
  );

  // ---------------------------------------------------------------------------
  // Beat register
  // ---------------------------------------------------------------------------
  logic [     DATA_W-1:0] beat_data_r;
  logic [     STRB_W-1:0] beat_keep_r;
  logic                   beat_last_r;
  logic [GROUP_IDX_W-1:0] group_r;
  logic [GROUP_IDX_W-1:0] group_end_r;
  logic [GROUP_IDX_W-1:0] keep_first;
  logic [GROUP_IDX_W-1:0] keep_last;
  logic                   group_free;
  logic                   group_take;
  logic                   emit_mem;
  logic                   emit_wrap;

  always_comb begin
    keep_first = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (i_rd_data.keep[group*GROUP_BYTES+:GROUP_BYTES] != '0) keep_first = GROUP_IDX_W'(group);
    end
    keep_last = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (i_rd_data.keep[group*GROUP_BYTES+:GROUP_BYTES] != '0) keep_last = GROUP_IDX_W'(group);
    end
  end

  logic grp_valid_r;

  assign group_free = !grp_valid_r || group_take;
  assign emit_mem = active_r && !stopping && group_free && beat_valid_r;
  assign emit_wrap  = active_r && !stopping && group_free && !beat_valid_r && mem_done_r &&
      (wrap_pos_r < wrap_len_r) && i_head_valid;
  assign beat_done = emit_mem && (group_r == group_end_r);
  assign beat_ready = !beat_valid_r || beat_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else if (stopping || i_stop) begin
      beat_valid_r <= 1'b0;
    end else if (load) begin
      beat_valid_r <= 1'b1;
    end else if (beat_done) begin
      beat_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      beat_data_r <= i_rd_data.data;
      beat_keep_r <= i_rd_data.keep;
      beat_last_r <= i_rd_data.last;
      group_r     <= keep_first;
      group_end_r <= keep_last;
    end else if (emit_mem) begin
      group_r <= group_r + GROUP_IDX_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Groups of up to four bytes in window order
  // ---------------------------------------------------------------------------
  logic [GROUP_BYTES-1:0] nibble;
  logic [    GROUP_W-1:0] mem_word;
  logic [    GROUP_W-1:0] mem_packed;
  logic [            2:0] mem_count;
  logic [    GROUP_W-1:0] wrap_word;
  logic [            2:0] wrap_count;
  logic [     WRAP_W-1:0] wrap_left;
  logic [    GROUP_W-1:0] grp_data_r;
  logic [            2:0] grp_count_r;
  logic [      BLK_W-1:0] grp_offset_r;
  logic                   grp_wrap_r;

  assign nibble   = beat_keep_r[group_r*GROUP_BYTES+:GROUP_BYTES];
  assign mem_word = beat_data_r[group_r*GROUP_W+:GROUP_W];

  // Keep is contiguous, so only the first group of a beat has a gap below.
  always_comb begin
    mem_packed = mem_word;
    if (!nibble[0]) mem_packed = mem_word >> SYM_W;
    if (!nibble[0] && !nibble[1]) mem_packed = mem_word >> (2 * SYM_W);
    if (!nibble[0] && !nibble[1] && !nibble[2]) mem_packed = mem_word >> (3 * SYM_W);
    mem_count = 3'(nibble[0]) + 3'(nibble[1]) + 3'(nibble[2]) + 3'(nibble[3]);
  end

  assign wrap_left  = wrap_len_r - wrap_pos_r;
  assign wrap_count = (wrap_left >= WRAP_W'(GROUP_BYTES)) ? 3'(GROUP_BYTES) : 3'(wrap_left);
  assign wrap_word  = i_head[wrap_pos_r[2]*GROUP_W+:GROUP_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grp_valid_r <= 1'b0;
    end else if (stopping || i_stop) begin
      grp_valid_r <= 1'b0;
    end else if (emit_mem || emit_wrap) begin
      grp_valid_r <= 1'b1;
    end else if (group_take) begin
      grp_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit_mem) begin
      grp_data_r  <= mem_packed;
      grp_count_r <= mem_count;
      grp_wrap_r  <= 1'b0;
    end else if (emit_wrap) begin
      grp_data_r  <= wrap_word;
      grp_count_r <= wrap_count;
      grp_wrap_r  <= 1'b1;
    end
    if (emit_mem || emit_wrap) grp_offset_r <= next_offset_r;
  end

  // ---------------------------------------------------------------------------
  // Lane progress
  // ---------------------------------------------------------------------------
  logic rec_valid_r;
  logic all_emitted;

  assign all_emitted = mem_done_r && (wrap_pos_r >= wrap_len_r) && !beat_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r   <= 1'b0;
      rec_mode_r <= 1'b0;
      mem_done_r <= 1'b0;
    end else begin
      if (start) begin
        active_r   <= (i_quarter_count != '0);
        rec_mode_r <= i_rec_start;
        mem_done_r <= 1'b0;
      end else if (stopping || i_stop) begin
        active_r <= 1'b0;
      end else begin
        if (beat_done && beat_last_r) mem_done_r <= 1'b1;
        if (active_r && all_emitted && !grp_valid_r && !rec_valid_r) active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      next_offset_r <= '0;
      wrap_pos_r    <= '0;
    end else begin
      if (emit_mem) next_offset_r <= next_offset_r + BLK_W'(mem_count);
      if (emit_wrap) begin
        next_offset_r <= next_offset_r + BLK_W'(wrap_count);
        wrap_pos_r    <= wrap_pos_r + WRAP_W'(GROUP_BYTES);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pre-read: CRC of the quarter and digit counts
  // ---------------------------------------------------------------------------
  logic                   pre_valid_r;
  logic [    GROUP_W-1:0] pre_data_r;
  logic [            2:0] pre_crc_count_r;
  logic [GROUP_BYTES-1:0] pre_count_en_r;
  logic [      BLK_W-1:0] crc_left;
  logic [            2:0] crc_count;
  logic [GROUP_BYTES-1:0] count_en;

  always_comb begin
    crc_left  = (grp_offset_r < count_r) ? (count_r - grp_offset_r) : '0;
    crc_count = (crc_left < BLK_W'(grp_count_r)) ? 3'(crc_left) : grp_count_r;
    for (int index = 0; index < GROUP_BYTES; index++) begin
      count_en[index] = (3'(index) < grp_count_r) &&
          ((grp_offset_r + BLK_W'(index)) >= BLK_W'(order_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_valid_r <= 1'b0;
    end else begin
      pre_valid_r <= grp_valid_r && !rec_mode_r && !stopping && !i_stop;
    end
  end

  always_ff @(posedge i_clk) begin
    pre_data_r      <= grp_data_r;
    pre_crc_count_r <= crc_count;
    pre_count_en_r  <= count_en;
  end

  dbs_crc32c #(
      .BYTES(GROUP_BYTES)
  ) u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_pre_start),
      .i_valid(pre_valid_r && (pre_crc_count_r != '0)),
      .i_data (pre_data_r),
      .i_count(pre_crc_count_r),
      .o_crc  (o_crc)
  );

  always_comb begin
    for (int index = 0; index < GROUP_BYTES; index++) begin
      o_hist_valid[index] = pre_valid_r && pre_count_en_r[index];
      o_hist_bin[index]   = pre_data_r[index*SYM_W+:SYM_W];
    end
  end

  assign o_pre_done = !rec_mode_r && !active_r && !pre_valid_r;

  // ---------------------------------------------------------------------------
  // Block head, captured by lane 0 in the pre-read
  // ---------------------------------------------------------------------------
  if (LANE == 0) begin : g_head
    logic [MAX_ORDER-1:0][SYM_W-1:0] capture_r;
    logic                            head_valid_r;
    logic [    BLK_W-1:0]            capture_need_r;
    logic [    BLK_W-1:0]            n_r;

    always_ff @(posedge i_clk) begin
      if (i_pre_start) begin
        capture_need_r <= (mem_len_r < BLK_W'(MAX_ORDER)) ? mem_len_r : BLK_W'(MAX_ORDER);
        n_r            <= i_n;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_valid_r <= 1'b0;
      end else if (i_pre_start) begin
        head_valid_r <= 1'b0;
      end else if (grp_valid_r && !grp_wrap_r && !rec_mode_r &&
                   ((grp_offset_r + BLK_W'(grp_count_r)) >= capture_need_r)) begin
        head_valid_r <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (grp_valid_r && !grp_wrap_r && !rec_mode_r) begin
        for (int index = 0; index < GROUP_BYTES; index++) begin
          if ((3'(index) < grp_count_r) &&
              ((grp_offset_r + BLK_W'(index)) < BLK_W'(MAX_ORDER))) begin
            capture_r[3'(grp_offset_r)+3'(index)] <= grp_data_r[index*SYM_W+:SYM_W];
          end
        end
      end
    end

    // A block shorter than the order repeats from its start.
    always_comb begin
      o_head = capture_r;
      for (int size = 1; size < MAX_ORDER; size++) begin
        if (n_r == BLK_W'(size)) begin
          for (int index = 0; index < MAX_ORDER; index++) begin
            o_head[index*SYM_W+:SYM_W] = capture_r[index%size];
          end
        end
      end
    end

    assign o_head_valid = head_valid_r;
  end else begin : g_no_head
    assign o_head       = '0;
    assign o_head_valid = 1'b0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_wrap;
    assign unused_wrap = grp_wrap_r;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // ---------------------------------------------------------------------------
  // Records: a window of k + 1 bytes
  // ---------------------------------------------------------------------------
  logic [REC_BYTES-1:0][SYM_W-1:0] window_r;
  logic [          1:0]            byte_index_r;
  logic [  ORDER_W-1:0]            fill_left_r;
  logic [    BLK_W-1:0]            position_r;
  logic                            rec_mark_r;
  logic                            rec_advance;
  logic [    SYM_W-1:0]            rec_byte;

  assign rec_advance = rec_mode_r && grp_valid_r && !stopping && (!rec_valid_r || i_rec_ready);
  assign rec_byte = grp_data_r[byte_index_r*SYM_W+:SYM_W];
  assign group_take  = rec_mode_r ? (rec_advance && (3'(byte_index_r) == grp_count_r - 3'd1)) :
      grp_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r  <= 1'b0;
      byte_index_r <= '0;
    end else if (start || stopping || i_stop) begin
      rec_valid_r  <= 1'b0;
      byte_index_r <= '0;
    end else if (rec_advance) begin
      rec_valid_r  <= (fill_left_r == '0);
      byte_index_r <= group_take ? 2'd0 : byte_index_r + 2'd1;
    end else if (i_rec_ready) begin
      rec_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      fill_left_r <= i_order;
      position_r  <= i_quarter_first;
    end else if (rec_advance) begin
      if (fill_left_r != '0) fill_left_r <= fill_left_r - ORDER_W'(1);
      else position_r <= position_r + BLK_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rec_advance) begin
      for (int index = 0; index < REC_BYTES; index++) begin
        if (index == int'(order_r)) begin
          window_r[index] <= rec_byte;
        end else if (index < int'(order_r)) begin
          window_r[index] <= window_r[(index+1)%REC_BYTES];
        end else begin
          window_r[index] <= '0;
        end
      end
      rec_mark_r <= (position_r == i_mark_slot);
    end
  end

  assign o_rec_valid = rec_valid_r;
  assign o_rec       = window_r;
  assign o_rec_mark  = rec_mark_r;

  // The memory master reports read errors to the scheduler, which stops the
  // job, so the error flag of a beat is not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rd_err;
  assign unused_rd_err = i_rd_data.err;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rec_valid && !i_rec_ready && !i_stop && !stopping) |=>
      (o_rec_valid && $stable(
      o_rec
  ) || i_stop));

  a_keep_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (load && !stopping) |-> (i_rd_data.keep != '0));

  a_wrap_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r |-> (wrap_len_r <= WRAP_W'(MAX_ORDER)));

  a_pre_no_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (grp_valid_r && !rec_mode_r) |-> group_take);
`endif

endmodule
