// =============================================================================
// dbs_mem_read_stream.sv
// One read stream with its buffer slots and output queue
// =============================================================================

module dbs_mem_read_stream
  import dbs_pkg::*;
#(
    parameter  int unsigned SLOT_BASE   = 0,
    parameter  int unsigned SLOT_COUNT  = 3,
    localparam int unsigned BEAT_ADDR_W = ADDR_W - BEAT_SHIFT,
    localparam int unsigned BURST_W     = $clog2(RD_BURST_BEATS),
    localparam int unsigned WORD_W      = $clog2(RD_SLOTS * RD_BURST_BEATS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Client
    input  logic                 i_req_valid,
    output logic                 o_req_ready,
    input  rd_req_t              i_req,
    output logic                 o_data_valid,
    input  logic                 i_data_ready,
    output rd_data_t             o_data,
    input  logic                 i_cancel,
    output logic                 o_busy,
    output logic     [JOB_W-1:0] o_job,

    // Burst issue
    output logic                   o_issue_valid,
    output logic [BEAT_ADDR_W-1:0] o_issue_addr,
    output logic [    BURST_W-1:0] o_issue_beats_m1,
    input  logic                   i_issue_grant,

    // Returning beats
    input  logic                   i_fill_valid,
    input  logic                   i_fill_last,
    input  logic [            1:0] i_fill_resp,
    output logic [     WORD_W-1:0] o_fill_word,
    output logic                   o_fill_error,
    output logic [            1:0] o_fill_error_resp,
    output logic [BEAT_ADDR_W-1:0] o_fill_error_addr,

    // Buffer reads
    output logic              o_fetch_valid,
    output logic [WORD_W-1:0] o_fetch_word,
    input  logic              i_fetch_grant,
    input  logic [DATA_W-1:0] i_fetch_data
);

  localparam int unsigned BEATS_W = LEN_W - BEAT_SHIFT + 1;
  localparam int unsigned INDEX_W = (SLOT_COUNT > 1) ? $clog2(SLOT_COUNT) : 1;
  localparam int unsigned SLOT_W = $clog2(RD_SLOTS);
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              first;
    logic              last;
    logic              err;
  } queue_entry_t;

  function automatic logic [INDEX_W-1:0] next_index(input logic [INDEX_W-1:0] index);
    return (index == INDEX_W'(SLOT_COUNT - 1)) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [WORD_W-1:0] slot_word(input logic [INDEX_W-1:0] index,
                                                  input logic [BURST_W-1:0] beat);
    logic [SLOT_W-1:0] slot;
    slot = SLOT_W'(SLOT_BASE) + SLOT_W'(index);
    return {slot, beat};
  endfunction

  // Bursts after the first start on a window boundary.
  function automatic logic [BEAT_ADDR_W-1:0] next_window(
      input logic [BEAT_ADDR_W-BURST_W-1:0] window);
    return {window + 1'b1, BURST_W'(0)};
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic                   busy_r;
  logic                   cancel_r;
  logic                   first_r;
  logic [      JOB_W-1:0] job_r;
  logic [ BEAT_SHIFT-1:0] start_offset_r;
  logic [ BEAT_SHIFT-1:0] end_offset_r;
  logic [BEAT_ADDR_W-1:0] issue_addr_r;
  logic [    BEATS_W-1:0] issue_left_r;
  logic [BEAT_ADDR_W-1:0] return_addr_r;
  logic [    BEATS_W-1:0] deliver_left_r;

  logic [ SLOT_COUNT-1:0] slot_held_r;
  logic [ SLOT_COUNT-1:0] slot_full_r;
  logic [ SLOT_COUNT-1:0] slot_err_r;
  logic [    BURST_W-1:0] slot_last_r     [SLOT_COUNT];
  logic [    INDEX_W-1:0] issue_slot_r;
  logic [    INDEX_W-1:0] fill_slot_r;
  logic [    INDEX_W-1:0] fetch_slot_r;
  logic [    BURST_W-1:0] fill_beat_r;
  logic [    BURST_W-1:0] fetch_beat_r;
  logic                   burst_err_r;
  logic [            1:0] burst_resp_r;

  logic                   pending_r;
  logic                   pending_first_r;
  logic                   pending_last_r;
  logic                   pending_err_r;

  // ---------------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------------

  logic                   accept;
  logic                   req_empty;
  logic [ BEAT_SHIFT-1:0] req_offset;
  logic [        LEN_W:0] req_bytes;
  logic [    BEATS_W-1:0] req_beats;

  assign o_req_ready = !busy_r;
  assign accept      = i_req_valid && !busy_r;
  assign req_empty   = (i_req.len == '0);
  assign req_offset  = i_req.addr[BEAT_SHIFT-1:0];
  assign req_bytes   = {1'b0, i_req.len} + (LEN_W + 1)'(req_offset) + (LEN_W + 1)'(BEAT_BYTES - 1);
  assign req_beats   = BEATS_W'(req_bytes >> BEAT_SHIFT);
  assign o_busy      = busy_r;
  assign o_job       = job_r;

  // ---------------------------------------------------------------------------
  // Burst issue
  // ---------------------------------------------------------------------------

  logic [BURST_W:0] to_boundary;
  logic             issue_more;
  logic             issue_short;
  logic [BURST_W:0] issue_beats;

  assign to_boundary      = (BURST_W + 1)'(RD_BURST_BEATS) - {1'b0, issue_addr_r[BURST_W-1:0]};
  assign issue_more       = (issue_left_r != '0);
  assign issue_short      = (issue_left_r < BEATS_W'(to_boundary));
  assign issue_beats      = issue_short ? issue_left_r[BURST_W:0] : to_boundary;
  assign o_issue_valid    = busy_r && !cancel_r && issue_more && !slot_held_r[issue_slot_r];
  assign o_issue_addr     = issue_addr_r;
  assign o_issue_beats_m1 = BURST_W'(issue_beats - 1'b1);

  // ---------------------------------------------------------------------------
  // Fill
  // ---------------------------------------------------------------------------

  logic beat_error;
  logic fill_end;

  assign beat_error        = i_fill_resp[1];
  assign fill_end          = i_fill_valid && i_fill_last;
  assign o_fill_word       = slot_word(fill_slot_r, fill_beat_r);
  assign o_fill_error      = fill_end && (burst_err_r || beat_error);
  assign o_fill_error_resp = burst_err_r ? burst_resp_r : i_fill_resp;
  assign o_fill_error_addr = return_addr_r;

  // ---------------------------------------------------------------------------
  // Fetch and release
  // ---------------------------------------------------------------------------

  logic [COUNT_W-1:0] queue_count;
  logic [  COUNT_W:0] queue_used;
  logic               queue_room;
  logic               fetch_end;
  logic               drop_slot;
  logic               release_slot;

  assign queue_used    = {1'b0, queue_count} + (COUNT_W + 1)'(pending_r);
  assign queue_room    = (queue_used < (COUNT_W + 1)'(QUEUE_DEPTH));
  assign o_fetch_valid = busy_r && !cancel_r && slot_full_r[fetch_slot_r] && queue_room;
  assign o_fetch_word  = slot_word(fetch_slot_r, fetch_beat_r);
  assign fetch_end     = (fetch_beat_r == slot_last_r[fetch_slot_r]);

  // A cancelled stream frees each slot as soon as its burst is complete.
  assign drop_slot     = cancel_r && slot_full_r[fetch_slot_r];
  assign release_slot  = (i_fetch_grant && fetch_end) || drop_slot;

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------

  queue_entry_t              queue_in;
  queue_entry_t              queue_out;
  logic                      queue_in_ready;
  logic                      queue_valid;
  logic                      queue_pop;
  logic         [STRB_W-1:0] keep_head;
  logic         [STRB_W-1:0] keep_tail;
  logic                      tail_partial;
  logic                      finish;
  logic                      drained;

  always_comb begin
    queue_in.data  = i_fetch_data;
    queue_in.first = pending_first_r;
    queue_in.last  = pending_last_r;
    queue_in.err   = pending_err_r;
  end

  // Beats still queued after a cancel are popped and dropped.
  assign queue_pop = queue_valid && (cancel_r || i_data_ready);

  dbs_fifo #(
      .WIDTH($bits(queue_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (pending_r),
      .o_in_ready (queue_in_ready),
      .i_in_data  (queue_in),
      .o_out_valid(queue_valid),
      .i_out_ready(queue_pop),
      .o_out_data (queue_out),
      .o_count    (queue_count)
  );

  assign keep_head    = queue_out.first ? ({STRB_W{1'b1}} << start_offset_r) : '1;
  assign tail_partial = queue_out.last && (end_offset_r != '0);
  assign keep_tail    = tail_partial ? ~({STRB_W{1'b1}} << end_offset_r) : '1;

  assign o_data_valid = queue_valid && !cancel_r;

  always_comb begin
    o_data.data = queue_out.data;
    o_data.keep = keep_head & keep_tail;
    o_data.last = queue_out.last;
    o_data.err  = queue_out.err;
  end

  assign finish  = o_data_valid && i_data_ready && queue_out.last;
  assign drained = cancel_r && (slot_held_r == '0) && (queue_count == '0) && !pending_r;

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r         <= 1'b0;
      cancel_r       <= 1'b0;
      first_r        <= 1'b0;
      issue_left_r   <= '0;
      deliver_left_r <= '0;
      slot_held_r    <= '0;
      slot_full_r    <= '0;
      issue_slot_r   <= '0;
      fill_slot_r    <= '0;
      fetch_slot_r   <= '0;
      fill_beat_r    <= '0;
      fetch_beat_r   <= '0;
      burst_err_r    <= 1'b0;
      pending_r      <= 1'b0;
    end else begin
      pending_r <= i_fetch_grant;

      // Burst issue
      if (i_issue_grant) begin
        slot_held_r[issue_slot_r] <= 1'b1;
        issue_slot_r              <= next_index(issue_slot_r);
        issue_left_r              <= issue_left_r - BEATS_W'(issue_beats);
      end

      // Fill
      if (i_fill_valid) begin
        if (i_fill_last) begin
          slot_full_r[fill_slot_r] <= 1'b1;
          fill_slot_r              <= next_index(fill_slot_r);
          fill_beat_r              <= '0;
          burst_err_r              <= 1'b0;
        end else begin
          fill_beat_r <= fill_beat_r + 1'b1;
          if (beat_error) burst_err_r <= 1'b1;
        end
      end

      // Fetch and release
      if (i_fetch_grant) begin
        deliver_left_r <= deliver_left_r - 1'b1;
        first_r        <= 1'b0;
      end
      if (release_slot) begin
        slot_held_r[fetch_slot_r] <= 1'b0;
        slot_full_r[fetch_slot_r] <= 1'b0;
        fetch_slot_r              <= next_index(fetch_slot_r);
        fetch_beat_r              <= '0;
      end else if (i_fetch_grant) begin
        fetch_beat_r <= fetch_beat_r + 1'b1;
      end

      // Request
      if (accept) begin
        busy_r         <= !req_empty;
        cancel_r       <= !req_empty && i_cancel;
        first_r        <= 1'b1;
        issue_left_r   <= req_empty ? '0 : req_beats;
        deliver_left_r <= req_empty ? '0 : req_beats;
      end else if (finish || drained) begin
        busy_r   <= 1'b0;
        cancel_r <= 1'b0;
      end else if (busy_r && i_cancel) begin
        cancel_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Data registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (accept) begin
      job_r          <= i_req.job;
      start_offset_r <= i_req.addr[BEAT_SHIFT-1:0];
      end_offset_r   <= i_req.addr[BEAT_SHIFT-1:0] + i_req.len[BEAT_SHIFT-1:0];
      issue_addr_r   <= i_req.addr[ADDR_W-1:BEAT_SHIFT];
      return_addr_r  <= i_req.addr[ADDR_W-1:BEAT_SHIFT];
    end else begin
      if (i_issue_grant) issue_addr_r <= next_window(issue_addr_r[BEAT_ADDR_W-1:BURST_W]);
      if (fill_end) return_addr_r <= next_window(return_addr_r[BEAT_ADDR_W-1:BURST_W]);
    end

    if (i_issue_grant) slot_last_r[issue_slot_r] <= o_issue_beats_m1;
    if (fill_end) slot_err_r[fill_slot_r] <= burst_err_r || beat_error;
    if (i_fill_valid && !i_fill_last && beat_error && !burst_err_r) burst_resp_r <= i_fill_resp;

    if (i_fetch_grant) begin
      pending_first_r <= first_r;
      pending_last_r  <= (deliver_left_r == BEATS_W'(1));
      pending_err_r   <= slot_err_r[fetch_slot_r];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    if (SLOT_COUNT < 1 || SLOT_BASE + SLOT_COUNT > RD_SLOTS) begin
      $error("dbs_mem_read_stream: slot range outside the read buffer");
    end
    if (SLOT_W + BURST_W != WORD_W) $error("dbs_mem_read_stream: buffer word width mismatch");
  end

  a_slot_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ({1'b0, issue_slot_r} < (INDEX_W + 1)'(SLOT_COUNT))
      && ({1'b0, fill_slot_r} < (INDEX_W + 1)'(SLOT_COUNT))
      && ({1'b0, fetch_slot_r} < (INDEX_W + 1)'(SLOT_COUNT)));

  a_full_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_full_r & ~slot_held_r) == '0);

  a_fill_open_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid |-> slot_held_r[fill_slot_r] && !slot_full_r[fill_slot_r]);

  a_fill_burst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid |-> (i_fill_last == (fill_beat_r == slot_last_r[fill_slot_r])));

  a_fetch_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (slot_held_r != '0) |-> slot_held_r[fetch_slot_r]);

  a_issue_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_grant |-> o_issue_valid);

  a_fetch_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fetch_grant |-> o_fetch_valid);

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> queue_in_ready);

  a_idle_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !busy_r |-> (slot_held_r == '0) && !pending_r && (queue_count == '0)
      && (issue_slot_r == fill_slot_r) && (fill_slot_r == fetch_slot_r));

  a_last_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_data_valid && o_data.last) |-> (deliver_left_r == '0) && (issue_left_r == '0)
      && (slot_held_r == '0));

  a_keep_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_data_valid |-> (o_data.keep != '0));

  a_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_data_valid && !i_data_ready && !i_cancel) |=> o_data_valid && $stable(
      o_data
  ));
`endif

endmodule
