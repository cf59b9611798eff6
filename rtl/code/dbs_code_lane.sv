// =============================================================================
// dbs_code_lane.sv
// Coding lane from an L quarter to its substream
// =============================================================================

module dbs_code_lane
  import dbs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Command and result
    input  logic      i_cmd_valid,
    output logic      o_cmd_ready,
    input  code_cmd_t i_cmd,
    output logic      o_res_valid,
    input  logic      i_res_ready,
    output code_res_t o_res,
    input  logic      i_stop,

    // L read stream
    output logic     o_rd_req_valid,
    input  logic     i_rd_req_ready,
    output rd_req_t  o_rd_req,
    input  logic     i_rd_data_valid,
    output logic     o_rd_data_ready,
    // Read and write errors reach the scheduler through the master's error
    // report, which then stops the lane
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_data_t i_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     o_rd_cancel,
    input  logic     i_rd_busy,

    // Substream write stream
    output logic                    o_wr_cmd_valid,
    input  logic                    i_wr_cmd_ready,
    output wr_cmd_t                 o_wr_cmd,
    output logic                    o_wr_data_valid,
    input  logic                    i_wr_data_ready,
    output wr_data_t                o_wr_data,
    input  logic                    i_wr_resp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                    i_wr_resp_err,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [WR_CNT_W-1:0] i_wr_inflight
);

  localparam int unsigned RUN_W = 23;
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUP_W = $clog2(GROUP + 1);
  localparam int unsigned TOKENS = 64;
  localparam int unsigned TOKEN_W = 1 + RUN_W + SYM_W + 1;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_CLEAR  = 3'd1,
    ST_RUN    = 3'd2,
    ST_STOP   = 3'd3,
    ST_RESULT = 3'd4
  } state_e;

  // ---------------------------------------------------------------------------
  // Command control
  // ---------------------------------------------------------------------------
  state_e                  state_r;
  code_cmd_t               cmd_r;
  logic      [CYCLE_W-1:0] cycles_r;
  code_res_t               res_r;
  logic                    req_pending_r;
  logic                    req_open_r;
  logic                    cancel_sent_r;
  logic                    datapath_rst_n;
  logic                    unpack_rst_n;

  logic                    packer_overflow;
  logic                    packer_done;
  logic                    packer_quiet;
  logic      [  LEN_W-1:0] packer_length;
  logic                    stop_quiet;

  logic                    cmd_take;
  logic                    beat_take;

  // Every command starts from a one-cycle clear of the datapath, which puts
  // the move-to-front list, the contexts and the coder back to their start.
  assign datapath_rst_n = i_rst_n && (state_r != ST_CLEAR);

  // The unpacker runs only in the run state. A beat it was offered may be
  // withdrawn when the lane stops, so it is held in reset from then on.
  assign unpack_rst_n = i_rst_n && (state_r == ST_RUN);

  assign o_cmd_ready = (state_r == ST_IDLE);
  assign cmd_take = i_cmd_valid && o_cmd_ready;
  assign o_res_valid = (state_r == ST_RESULT);
  assign o_res = res_r;

  assign o_rd_req_valid = req_pending_r;
  assign o_rd_req = '{addr: cmd_r.l_addr, len: LEN_W'(cmd_r.count), job: cmd_r.job};
  assign o_rd_cancel = (state_r == ST_STOP) && req_open_r && !req_pending_r && !cancel_sent_r;

  // Leave the stop state only once the cancel has been seen by the master for
  // a cycle, so that its busy flag covers every burst of the request.
  assign stop_quiet = packer_quiet && !req_pending_r && (!req_open_r || cancel_sent_r)
                   && !i_rd_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= ST_IDLE;
      cmd_r         <= '0;
      cycles_r      <= '0;
      res_r         <= '0;
      req_pending_r <= 1'b0;
      req_open_r    <= 1'b0;
      cancel_sent_r <= 1'b0;
    end else begin
      if (state_r inside {ST_CLEAR, ST_RUN, ST_STOP}) cycles_r <= cycles_r + 1'b1;
      if (o_rd_req_valid && i_rd_req_ready) begin
        req_pending_r <= 1'b0;
        req_open_r    <= 1'b1;
      end
      if (beat_take && i_rd_data.last) req_open_r <= 1'b0;
      if (o_rd_cancel) cancel_sent_r <= 1'b1;

      case (state_r)
        ST_IDLE: begin
          if (cmd_take) begin
            cmd_r         <= i_cmd;
            cycles_r      <= CYCLE_W'(1);
            res_r         <= '{length: '0, cycles: CYCLE_W'(1), overflow: 1'b0, stopped: 1'b0};
            cancel_sent_r <= 1'b0;
            state_r       <= (i_cmd.count == '0) ? ST_RESULT : ST_CLEAR;
          end
        end
        ST_CLEAR: begin
          if (i_stop) begin
            res_r.stopped <= 1'b1;
            state_r       <= ST_STOP;
          end else begin
            req_pending_r <= 1'b1;
            state_r       <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (i_stop) begin
            res_r.stopped <= 1'b1;
            state_r       <= ST_STOP;
          end else if (packer_overflow) begin
            state_r <= ST_STOP;
          end else if (packer_done) begin
            res_r.length <= packer_length;
            res_r.cycles <= cycles_r + 1'b1;
            state_r      <= ST_RESULT;
          end
        end
        ST_STOP: begin
          if (i_stop) res_r.stopped <= 1'b1;
          if (stop_quiet && !o_rd_cancel) begin
            res_r.length   <= packer_length;
            res_r.cycles   <= cycles_r + 1'b1;
            res_r.overflow <= packer_overflow;
            state_r        <= ST_RESULT;
          end
        end
        default: begin
          if (i_res_ready) state_r <= ST_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // L reader
  // ---------------------------------------------------------------------------
  logic               group_valid;
  logic               group_ready;
  logic [8*GROUP-1:0] group_data;
  logic [GROUP_W-1:0] group_count;
  logic               group_last;
  logic               beat_ready;
  logic [        1:0] byte_index_r;
  logic [  BLK_W-1:0] sym_left_r;
  logic               sym_valid;
  logic               sym_ready;
  logic               sym_take;
  logic [  SYM_W-1:0] sym;
  logic               sym_last;

  // Beats are dropped outside the run state, so a cancelled request drains
  assign o_rd_data_ready = (state_r == ST_RUN) ? beat_ready : 1'b1;
  assign beat_take       = i_rd_data_valid && o_rd_data_ready;

  dbs_beat_unpack #(
      .OUT_BYTES(GROUP),
      .DATA_W   (DATA_W)
  ) u_unpack (
      .i_clk       (i_clk),
      .i_rst_n     (unpack_rst_n),
      .i_beat_valid(i_rd_data_valid),
      .o_beat_ready(beat_ready),
      .i_beat_data (i_rd_data.data),
      .i_beat_keep (i_rd_data.keep),
      .i_beat_last (i_rd_data.last),
      .o_valid     (group_valid),
      .i_ready     (group_ready),
      .o_data      (group_data),
      .o_count     (group_count),
      .o_last      (group_last)
  );

  // One symbol per cycle out of each group
  assign sym_valid   = group_valid && (sym_left_r != '0) && (state_r == ST_RUN);
  assign sym_take    = sym_valid && sym_ready;
  assign sym         = group_data[8*byte_index_r+:8];
  assign sym_last    = (sym_left_r == BLK_W'(1));
  assign group_ready = sym_take && (GROUP_W'(byte_index_r) == group_count - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!datapath_rst_n) begin
      byte_index_r <= '0;
      sym_left_r   <= cmd_r.count;
    end else if (sym_take) begin
      byte_index_r <= group_ready ? '0 : byte_index_r + 1'b1;
      sym_left_r   <= sym_left_r - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Move-to-front and token queue
  // ---------------------------------------------------------------------------
  logic               mtf_tok_valid;
  logic               mtf_tok_ready;
  logic [TOKEN_W-1:0] mtf_tok;
  logic               tok_valid;
  logic               tok_ready;
  logic [TOKEN_W-1:0] tok;
  logic               mtf_run;
  logic [  RUN_W-1:0] mtf_run_len;
  logic [  SYM_W-1:0] mtf_rank;
  logic               mtf_last;

  dbs_mtf_rle #(
      .RUN_W(RUN_W)
  ) u_mtf_rle (
      .i_clk        (i_clk),
      .i_rst_n      (datapath_rst_n),
      .i_mtf_sc     (cmd_r.mtf_sc),
      .i_sym_valid  (sym_valid),
      .o_sym_ready  (sym_ready),
      .i_sym        (sym),
      .i_sym_last   (sym_last),
      .o_tok_valid  (mtf_tok_valid),
      .i_tok_ready  (mtf_tok_ready),
      .o_tok_run    (mtf_run),
      .o_tok_run_len(mtf_run_len),
      .o_tok_rank   (mtf_rank),
      .o_tok_last   (mtf_last)
  );

  assign mtf_tok = {mtf_run, mtf_run_len, mtf_rank, mtf_last};

  dbs_fifo #(
      .WIDTH(TOKEN_W),
      .DEPTH(TOKENS)
  ) u_token_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (datapath_rst_n),
      .i_in_valid (mtf_tok_valid),
      .o_in_ready (mtf_tok_ready),
      .i_in_data  (mtf_tok),
      .o_out_valid(tok_valid),
      .i_out_ready(tok_ready),
      .o_out_data (tok),
      // The occupancy count is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Range coder and packer
  // ---------------------------------------------------------------------------
  logic        byte_valid;
  logic        byte_ready;
  logic [ 1:0] byte_count;
  logic [15:0] byte_data;
  logic        byte_last;

  dbs_range_coder #(
      .RUN_W(RUN_W)
  ) u_range_coder (
      .i_clk        (i_clk),
      .i_rst_n      (datapath_rst_n),
      .i_tok_valid  (tok_valid),
      .o_tok_ready  (tok_ready),
      .i_tok_run    (tok[TOKEN_W-1]),
      .i_tok_run_len(tok[TOKEN_W-2-:RUN_W]),
      .i_tok_rank   (tok[SYM_W:1]),
      .i_tok_last   (tok[0]),
      .o_valid      (byte_valid),
      .i_ready      (byte_ready),
      .o_count      (byte_count),
      .o_data       (byte_data),
      .o_last       (byte_last)
  );

  // The packer issues nothing outside the run state, so the lines left after a
  // stop are never written
  dbs_code_packer u_packer (
      .i_clk          (i_clk),
      .i_rst_n        (datapath_rst_n),
      .i_base         (cmd_r.out_addr),
      .i_limit        (cmd_r.out_limit),
      .i_job          (cmd_r.job),
      .i_stop         (state_r != ST_RUN),
      .i_valid        (byte_valid),
      .o_ready        (byte_ready),
      .i_count        (byte_count),
      .i_data         (byte_data),
      .i_last         (byte_last),
      .o_length       (packer_length),
      .o_overflow     (packer_overflow),
      .o_done         (packer_done),
      .o_quiet        (packer_quiet),
      .o_wr_cmd_valid (o_wr_cmd_valid),
      .i_wr_cmd_ready (i_wr_cmd_ready),
      .o_wr_cmd       (o_wr_cmd),
      .o_wr_data_valid(o_wr_data_valid),
      .i_wr_data_ready(i_wr_data_ready),
      .o_wr_data      (o_wr_data),
      .i_wr_resp_valid(i_wr_resp_valid),
      .i_wr_inflight  (i_wr_inflight)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_res_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_res_valid && !i_res_ready) |=> (o_res_valid && $stable(
      o_res
  )));

  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_req_valid && !i_rd_req_ready) |=> (o_rd_req_valid && $stable(
      o_rd_req
  )));

  a_last_symbol_ends_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sym_take && sym_last) |-> (group_ready && group_last));

  a_group_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      group_valid |-> ((group_count != '0) && (group_count <= GROUP_W'(GROUP))));

  a_quarter_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_r.count <= BLK_W'(1 << (RUN_W - 1)));

  a_no_write_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r inside {ST_IDLE, ST_RESULT}) |-> (!o_wr_cmd_valid && !o_rd_req_valid));

  // A stop seen before the result is offered, including after an overflow,
  // marks the result stopped until it is taken
  a_stop_sets_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_stop && !o_cmd_ready && !o_res_valid) |=>
      (o_res.stopped until_with (o_res_valid && i_res_ready)));
`endif

endmodule
