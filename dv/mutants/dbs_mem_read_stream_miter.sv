// =============================================================================
// dbs_mem_read_stream_miter.sv
// Product and mutated read stream under the same inputs
// =============================================================================

module dbs_mem_read_stream_miter
  import dbs_pkg::*;
#(
    parameter  int unsigned SLOT_BASE   = 0,
    parameter  int unsigned SLOT_COUNT  = 5,
    localparam int unsigned BEAT_ADDR_W = ADDR_W - BEAT_SHIFT,
    localparam int unsigned BURST_W     = $clog2(RD_BURST_BEATS),
    localparam int unsigned WORD_W      = $clog2(RD_SLOTS * RD_BURST_BEATS)
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_req_valid,
    input rd_req_t              i_req,
    input logic                 i_data_ready,
    input logic                 i_cancel,
    input logic                 i_issue_grant,
    input logic                 i_fill_valid,
    input logic                 i_fill_last,
    input logic    [       1:0] i_fill_resp,
    input logic                 i_fetch_grant,
    input logic    [DATA_W-1:0] i_fetch_data
);

  localparam int unsigned COPIES = 2;
  localparam int unsigned GOLD = 0;
  localparam int unsigned GATE = 1;
  localparam int unsigned INDEX_W = (SLOT_COUNT > 1) ? $clog2(SLOT_COUNT) : 1;
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);

  // ---------------------------------------------------------------------------
  // Both copies
  // ---------------------------------------------------------------------------

  logic                       req_ready      [COPIES];
  logic                       data_valid     [COPIES];
  rd_data_t                   data           [COPIES];
  logic                       busy           [COPIES];
  logic     [      JOB_W-1:0] job            [COPIES];
  logic                       issue_valid    [COPIES];
  logic     [BEAT_ADDR_W-1:0] issue_addr     [COPIES];
  logic     [    BURST_W-1:0] issue_beats_m1 [COPIES];
  logic     [     WORD_W-1:0] fill_word      [COPIES];
  logic                       fill_error     [COPIES];
  logic     [            1:0] fill_error_resp[COPIES];
  logic     [BEAT_ADDR_W-1:0] fill_error_addr[COPIES];
  logic                       fetch_valid    [COPIES];
  logic     [     WORD_W-1:0] fetch_word     [COPIES];

  dbs_mem_read_stream #(
      .SLOT_BASE (SLOT_BASE),
      .SLOT_COUNT(SLOT_COUNT)
  ) u_gold (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_req_valid      (i_req_valid),
      .o_req_ready      (req_ready[GOLD]),
      .i_req            (i_req),
      .o_data_valid     (data_valid[GOLD]),
      .i_data_ready     (i_data_ready),
      .o_data           (data[GOLD]),
      .i_cancel         (i_cancel),
      .o_busy           (busy[GOLD]),
      .o_job            (job[GOLD]),
      .o_issue_valid    (issue_valid[GOLD]),
      .o_issue_addr     (issue_addr[GOLD]),
      .o_issue_beats_m1 (issue_beats_m1[GOLD]),
      .i_issue_grant    (i_issue_grant),
      .i_fill_valid     (i_fill_valid),
      .i_fill_last      (i_fill_last),
      .i_fill_resp      (i_fill_resp),
      .o_fill_word      (fill_word[GOLD]),
      .o_fill_error     (fill_error[GOLD]),
      .o_fill_error_resp(fill_error_resp[GOLD]),
      .o_fill_error_addr(fill_error_addr[GOLD]),
      .o_fetch_valid    (fetch_valid[GOLD]),
      .o_fetch_word     (fetch_word[GOLD]),
      .i_fetch_grant    (i_fetch_grant),
      .i_fetch_data     (i_fetch_data)
  );

  dbs_mem_read_stream_mutant #(
      .SLOT_BASE (SLOT_BASE),
      .SLOT_COUNT(SLOT_COUNT)
  ) u_gate (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_req_valid      (i_req_valid),
      .o_req_ready      (req_ready[GATE]),
      .i_req            (i_req),
      .o_data_valid     (data_valid[GATE]),
      .i_data_ready     (i_data_ready),
      .o_data           (data[GATE]),
      .i_cancel         (i_cancel),
      .o_busy           (busy[GATE]),
      .o_job            (job[GATE]),
      .o_issue_valid    (issue_valid[GATE]),
      .o_issue_addr     (issue_addr[GATE]),
      .o_issue_beats_m1 (issue_beats_m1[GATE]),
      .i_issue_grant    (i_issue_grant),
      .i_fill_valid     (i_fill_valid),
      .i_fill_last      (i_fill_last),
      .i_fill_resp      (i_fill_resp),
      .o_fill_word      (fill_word[GATE]),
      .o_fill_error     (fill_error[GATE]),
      .o_fill_error_resp(fill_error_resp[GATE]),
      .o_fill_error_addr(fill_error_addr[GATE]),
      .o_fetch_valid    (fetch_valid[GATE]),
      .o_fetch_word     (fetch_word[GATE]),
      .i_fetch_grant    (i_fetch_grant),
      .i_fetch_data     (i_fetch_data)
  );

  // ---------------------------------------------------------------------------
  // State of both copies
  // ---------------------------------------------------------------------------

  // Every register but first_r, whose values may differ while the stream is
  // idle
  logic same_control;
  logic same_data;
  logic same_slots;
  logic same_queue;

  assign same_control = (u_gold.busy_r == u_gate.busy_r)
      && (u_gold.cancel_r == u_gate.cancel_r)
      && (u_gold.issue_left_r == u_gate.issue_left_r)
      && (u_gold.deliver_left_r == u_gate.deliver_left_r)
      && (u_gold.slot_held_r == u_gate.slot_held_r)
      && (u_gold.slot_full_r == u_gate.slot_full_r)
      && (u_gold.issue_slot_r == u_gate.issue_slot_r)
      && (u_gold.fill_slot_r == u_gate.fill_slot_r)
      && (u_gold.fetch_slot_r == u_gate.fetch_slot_r)
      && (u_gold.fill_beat_r == u_gate.fill_beat_r)
      && (u_gold.fetch_beat_r == u_gate.fetch_beat_r)
      && (u_gold.burst_err_r == u_gate.burst_err_r)
      && (u_gold.pending_r == u_gate.pending_r);

  assign same_data = (u_gold.job_r == u_gate.job_r)
      && (u_gold.start_offset_r == u_gate.start_offset_r)
      && (u_gold.end_offset_r == u_gate.end_offset_r)
      && (u_gold.issue_addr_r == u_gate.issue_addr_r)
      && (u_gold.return_addr_r == u_gate.return_addr_r)
      && (u_gold.slot_err_r == u_gate.slot_err_r)
      && (u_gold.burst_resp_r == u_gate.burst_resp_r);

  always_comb begin
    same_slots = 1'b1;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      same_slots &= (u_gold.slot_last_r[slot] == u_gate.slot_last_r[slot]);
    end
  end

  always_comb begin
    same_queue = (u_gold.u_queue.count_r == u_gate.u_queue.count_r)
        && (u_gold.u_queue.g_flops.wr_ptr_r == u_gate.u_queue.g_flops.wr_ptr_r)
        && (u_gold.u_queue.g_flops.rd_ptr_r == u_gate.u_queue.g_flops.rd_ptr_r);
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      same_queue &= (u_gold.u_queue.g_flops.entry_r[entry]
          == u_gate.u_queue.g_flops.entry_r[entry]);
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  // Only an initial value can mark the first step of a formal trace
  /* verilator lint_off PROCASSINIT */
  logic started_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // Both copies power up in the same state, whatever it is, and are reset in
  // the first cycle. Outputs are compared from the second cycle on, because a
  // queue read pointer out of range before the reset reads an undefined word
  // that the solver may choose apart in the two copies.
  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  always_comb begin
    if (!started_r) begin
      m_same_power_up :
      assume (same_control && same_data && same_slots && same_queue
          && (u_gold.first_r == u_gate.first_r)
          && (u_gold.pending_first_r == u_gate.pending_first_r)
          && (u_gold.pending_last_r == u_gate.pending_last_r)
          && (u_gold.pending_err_r == u_gate.pending_err_r));
    end
  end

  // A fetch is granted only to a stream that asks, as dbs_rr_arb's
  // a_grant_requested proves for dbs_mem_read. No other input is held to its
  // protocol.
  m_fetch_granted :
  assume property (@(posedge i_clk) !i_rst_n || !i_fetch_grant || fetch_valid[GOLD]);

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  a_req_ready :
  assert property (@(posedge i_clk) !started_r || req_ready[GOLD] == req_ready[GATE]);

  a_data_valid :
  assert property (@(posedge i_clk) !started_r || data_valid[GOLD] == data_valid[GATE]);

  a_data :
  assert property (@(posedge i_clk) !started_r || data[GOLD] == data[GATE]);

  a_busy :
  assert property (@(posedge i_clk) !started_r || busy[GOLD] == busy[GATE]);

  a_job :
  assert property (@(posedge i_clk) !started_r || job[GOLD] == job[GATE]);

  a_issue :
  assert property (@(posedge i_clk) !started_r || (issue_valid[GOLD] == issue_valid[GATE])
      && (issue_addr[GOLD] == issue_addr[GATE])
      && (issue_beats_m1[GOLD] == issue_beats_m1[GATE]));

  a_fill :
  assert property (@(posedge i_clk) !started_r || (fill_word[GOLD] == fill_word[GATE])
      && (fill_error[GOLD] == fill_error[GATE])
      && (fill_error_resp[GOLD] == fill_error_resp[GATE])
      && (fill_error_addr[GOLD] == fill_error_addr[GATE]));

  a_fetch :
  assert property (@(posedge i_clk) !started_r || (fetch_valid[GOLD] == fetch_valid[GATE])
      && (fetch_word[GOLD] == fetch_word[GATE]));

  // ---------------------------------------------------------------------------
  // Invariant
  // ---------------------------------------------------------------------------

  // The two copies differ in first_r alone, and only while idle. A pending
  // beat carries the same first flag in both.
  a_same_state :
  assert property (@(posedge i_clk) same_control && same_data && same_slots && same_queue);

  // Slot and queue pointers stay in range after the reset. Out of range, a
  // read of a slot or queue entry would be undefined in each copy.
  a_pointer_range :
  assert property (@(posedge i_clk) !started_r
      || (({1'b0, u_gold.issue_slot_r} < (INDEX_W + 1)'(SLOT_COUNT))
      && ({1'b0, u_gold.fill_slot_r} < (INDEX_W + 1)'(SLOT_COUNT))
      && ({1'b0, u_gold.fetch_slot_r} < (INDEX_W + 1)'(SLOT_COUNT))
      && (u_gold.u_queue.g_flops.wr_ptr_r < QUEUE_PTR_W'(QUEUE_DEPTH))
      && (u_gold.u_queue.g_flops.rd_ptr_r < QUEUE_PTR_W'(QUEUE_DEPTH))));

  a_same_first_when_busy :
  assert property (@(posedge i_clk) !u_gold.busy_r || (u_gold.first_r == u_gate.first_r));

  a_same_pending :
  assert property (@(posedge i_clk) !u_gold.pending_r
      || ((u_gold.pending_first_r == u_gate.pending_first_r)
      && (u_gold.pending_last_r == u_gate.pending_last_r)
      && (u_gold.pending_err_r == u_gate.pending_err_r)));

endmodule
