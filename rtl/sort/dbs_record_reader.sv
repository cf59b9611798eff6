// =============================================================================
// dbs_record_reader.sv
// Reads one lane quarter of a record array
// =============================================================================

module dbs_record_reader
  import dbs_pkg::*;
#(
    parameter  int REC_BYTES = MAX_ORDER + 1,
    localparam int REC_W     = REC_BYTES * SYM_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Quarter
    input  logic              i_start,
    input  logic              i_stop,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ LEN_W-1:0] i_len,
    input  logic [ JOB_W-1:0] i_job,
    input  logic [       1:0] i_log_size,
    input  logic [ BLK_W-1:0] i_first_slot,
    input  logic [ BLK_W-1:0] i_mark_slot,
    output logic              o_quiet,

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

  localparam int OFFSET_W = BEAT_SHIFT;

  rd_req_t                req;
  logic                   stopping;

  logic                   beat_valid_r;
  logic    [  DATA_W-1:0] beat_data_r;
  logic    [OFFSET_W-1:0] offset_r;
  logic    [OFFSET_W-1:0] offset_end_r;
  logic                   beat_last_r;
  logic    [         1:0] log_size_r;
  logic    [   BLK_W-1:0] slot_r;

  logic                   rec_valid_r;
  logic    [   REC_W-1:0] rec_r;
  logic                   rec_mark_r;

  logic                   advance;
  logic                   beat_done;
  logic                   beat_ready;
  logic                   load;
  logic    [OFFSET_W-1:0] keep_first;
  logic    [OFFSET_W-1:0] keep_last;
  logic    [OFFSET_W-1:0] size_mask;
  // Only the low record bytes of the shifted beat are used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [  DATA_W-1:0] beat_shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Read request
  // ---------------------------------------------------------------------------
  assign req.addr = i_addr;
  assign req.len  = i_len;
  assign req.job  = i_job;

  dbs_read_requester u_requester (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_empty        (i_len == '0),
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

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      log_size_r <= i_log_size;
      slot_r     <= i_first_slot;
    end else if (advance) begin
      slot_r <= slot_r + BLK_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Beat register
  // ---------------------------------------------------------------------------
  always_comb begin
    keep_first = '0;
    for (int index = STRB_W - 1; index >= 0; index--) begin
      if (i_rd_data.keep[index]) keep_first = OFFSET_W'(index);
    end
    keep_last = '0;
    for (int index = 0; index < STRB_W; index++) begin
      if (i_rd_data.keep[index]) keep_last = OFFSET_W'(index);
    end
  end

  assign size_mask  = OFFSET_W'((1 << log_size_r) - 1);
  assign advance    = beat_valid_r && !stopping && (!rec_valid_r || i_rec_ready);
  assign beat_done  = advance && (offset_r == offset_end_r);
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
      beat_data_r  <= i_rd_data.data;
      offset_r     <= keep_first;
      offset_end_r <= keep_last & ~size_mask;
      beat_last_r  <= i_rd_data.last;
    end else if (advance) begin
      offset_r <= offset_r + (OFFSET_W'(1) << log_size_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Record register
  // ---------------------------------------------------------------------------
  assign beat_shifted = beat_data_r >> {offset_r, 3'b000};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= 1'b0;
    end else if (stopping || i_stop) begin
      rec_valid_r <= 1'b0;
    end else if (advance) begin
      rec_valid_r <= 1'b1;
    end else if (i_rec_ready) begin
      rec_valid_r <= 1'b0;
    end
  end

  // Bytes past the record size belong to the next record. They are never
  // used as a digit or written, so they are not masked.
  always_ff @(posedge i_clk) begin
    if (advance) begin
      rec_r      <= {SYM_W'(0), beat_shifted[REC_W-SYM_W-1:0]};
      rec_mark_r <= (slot_r == i_mark_slot);
    end
  end

  assign o_rec_valid = rec_valid_r;
  assign o_rec       = rec_r;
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

  a_keep_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (load && !stopping) |-> ((keep_first & size_mask) == '0));

  a_beat_last_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (beat_done && beat_last_r) |-> !o_rd_data_ready);
`endif

endmodule
