// =============================================================================
// dbs_read_requester.sv
// Read request, cancel and drain of one read stream
// =============================================================================

module dbs_read_requester
  import dbs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Unit
    input  logic    i_start,
    input  logic    i_empty,
    input  rd_req_t i_req,
    input  logic    i_stop,
    input  logic    i_beat_ready,
    output logic    o_beat_load,
    output logic    o_stopping,
    output logic    o_quiet,

    // Read stream
    output logic    o_rd_req_valid,
    input  logic    i_rd_req_ready,
    output rd_req_t o_rd_req,
    input  logic    i_rd_data_valid,
    output logic    o_rd_data_ready,
    input  logic    i_rd_data_last,
    output logic    o_rd_cancel,
    input  logic    i_rd_busy
);

  logic    req_valid_r;
  rd_req_t req_r;
  logic    open_r;
  logic    cancel_r;
  logic    stopping_r;
  logic    last_load;

  // ---------------------------------------------------------------------------
  // Request and cancel
  // ---------------------------------------------------------------------------
  assign last_load = o_beat_load && i_rd_data_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      open_r      <= 1'b0;
      cancel_r    <= 1'b0;
      stopping_r  <= 1'b0;
    end else begin
      cancel_r <= 1'b0;
      if (i_start) stopping_r <= 1'b0;
      if (i_start && !i_empty) begin
        req_valid_r <= 1'b1;
      end else if (req_valid_r && i_rd_req_ready) begin
        req_valid_r <= 1'b0;
        open_r      <= 1'b1;
      end
      if (last_load) open_r <= 1'b0;
      if (i_stop) stopping_r <= 1'b1;

      // A request is held until it is taken and then cancelled, because a
      // valid request can't be withdrawn.
      if ((i_stop || stopping_r) && open_r && !req_valid_r && !last_load) begin
        cancel_r <= 1'b1;
        open_r   <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) req_r <= i_req;
  end

  assign o_rd_req_valid  = req_valid_r;
  assign o_rd_req        = req_r;
  assign o_rd_cancel     = cancel_r;

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  // Data still arriving after a stop is taken and dropped.
  assign o_rd_data_ready = (open_r && i_beat_ready) || stopping_r;
  assign o_beat_load     = i_rd_data_valid && o_rd_data_ready;
  assign o_stopping      = stopping_r;
  assign o_quiet         = !req_valid_r && !open_r && !cancel_r && !i_rd_busy;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_req_valid && !i_rd_req_ready) |=> (o_rd_req_valid && $stable(
      o_rd_req
  )));

  // The memory master returns no beat for a zero length, so such a request
  // would stay open. Both users mark a zero length as empty.
  a_empty_for_zero_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_start && !i_empty) |-> (i_req.len != '0));

  a_no_start_while_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (!open_r && !req_valid_r));

  a_cancel_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_cancel |-> (!o_rd_req_valid && !open_r) ##1 !o_rd_cancel);

  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_data_valid |-> (open_r || stopping_r));
`endif

endmodule
