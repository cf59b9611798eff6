// =============================================================================
// dbs_mem_write_formal.sv
// Formal harness of the memory master write side
// =============================================================================

module dbs_mem_write_formal
  import dbs_pkg::*;
#(
    parameter bit                           FULL_SIZE   = 1'b0,
    parameter int unsigned                  ID_W        = 4,
    parameter logic        [WR_STREAMS-1:0] ACTIVE      = '1,
    parameter int unsigned                  LINE_FREE_W = 2
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic     [WR_STREAMS-1:0] i_cmd_valid,
    input wr_cmd_t  [WR_STREAMS-1:0] i_cmd,
    input logic     [WR_STREAMS-1:0] i_data_valid,
    input wr_data_t [WR_STREAMS-1:0] i_data,
    input logic                      i_awready,
    input logic                      i_wready,
    input logic                      i_bvalid,
    input logic     [      ID_W-1:0] i_bid,
    input logic     [           1:0] i_bresp,
    input logic                      i_watch
);

  // FULL_SIZE selects the job on the shipped package. It proves only the write
  // limit, from invariants that hold for any tag count, and leaves the client
  // commands and data free. The other job, on the reduced package, follows one
  // command through the port and checks order and response routing.
  localparam int unsigned TAG_W = 4;
  localparam int unsigned COUNT_W = FULL_SIZE ? 8 : 7;
  localparam int unsigned BEAT_ADDR_W = ADDR_W - BEAT_SHIFT;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [      JOBS-1:0]               job_busy;
  logic                                    idle;
  logic     [    STRB_W-1:0]               wstrb;
  /* verilator lint_on UNUSEDSIGNAL */

  wr_cmd_t  [WR_STREAMS-1:0]               wr_cmd;
  wr_data_t [WR_STREAMS-1:0]               wr_data;
  logic     [WR_STREAMS-1:0]               cmd_ready;
  logic     [WR_STREAMS-1:0]               data_ready;
  logic     [WR_STREAMS-1:0]               resp_valid;
  logic     [WR_STREAMS-1:0]               resp_err;
  logic     [WR_STREAMS-1:0][WR_CNT_W-1:0] inflight;
  logic                                    err_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  mem_err_t                                err;
  logic     [    DATA_W-1:0]               wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    awvalid;
  logic     [      ID_W-1:0]               awid;
  logic     [    ADDR_W-1:0]               awaddr;
  logic     [           7:0]               awlen;
  logic                                    wvalid;
  logic                                    wlast;
  logic                                    bready;
  logic     [WR_STREAMS-1:0][   TAG_W-1:0] data_seq_r;

  // On the reduced package the beats are aligned, and every data beat carries
  // its stream and its running number in the stream.
  for (genvar stream = 0; stream < WR_STREAMS; stream++) begin : g_client
    if (FULL_SIZE) begin : g_free
      assign wr_cmd[stream]  = i_cmd[stream];
      assign wr_data[stream] = i_data[stream];
    end else begin : g_tagged
      assign wr_cmd[stream] = '{
              addr: {i_cmd[stream].addr[ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(0)},
              beats_m1: i_cmd[stream].beats_m1,
              job: i_cmd[stream].job
          };
      assign wr_data[stream] = '{
              data: DATA_W'({data_seq_r[stream], TAG_W'(stream)}),
              strb: i_data[stream].strb,
              last: 1'b0
          };
    end
  end

  dbs_mem_write #(
      .AXI_ADDR_W(ADDR_W),
      .ID_W      (ID_W)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_cmd_valid (i_cmd_valid),
      .o_wr_cmd_ready (cmd_ready),
      .i_wr_cmd       (wr_cmd),
      .i_wr_data_valid(i_data_valid),
      .o_wr_data_ready(data_ready),
      .i_wr_data      (wr_data),
      .o_wr_resp_valid(resp_valid),
      .o_wr_resp_err  (resp_err),
      .o_wr_inflight  (inflight),
      .o_err_valid    (err_valid),
      .o_err          (err),
      .o_job_busy     (job_busy),
      .o_idle         (idle),
      .o_awvalid      (awvalid),
      .i_awready      (i_awready),
      .o_awid         (awid),
      .o_awaddr       (awaddr),
      .o_awlen        (awlen),
      .o_wvalid       (wvalid),
      .i_wready       (i_wready),
      .o_wdata        (wdata),
      .o_wstrb        (wstrb),
      .o_wlast        (wlast),
      .i_bvalid       (i_bvalid),
      .o_bready       (bready),
      .i_bid          (i_bid),
      .i_bresp        (i_bresp)
  );

  // ---------------------------------------------------------------------------
  // Handshakes and running counts
  // ---------------------------------------------------------------------------

  logic [WR_STREAMS-1:0]              cmd_fire;
  logic [WR_STREAMS-1:0]              data_fire;
  logic                               cmd_any;
  logic [  STREAM_W-1:0]              cmd_stream;
  logic                               aw_fire;
  logic                               w_fire;
  logic                               wlast_fire;
  logic                               b_fire;

  // Work still open, kept as differences so that the values stay bounded
  logic [   COUNT_W-1:0]              aw_open_r;
  logic [   COUNT_W-1:0]              w_open_r;
  logic [   COUNT_W-1:0]              port_open_r;
  logic [WR_STREAMS-1:0][COUNT_W-1:0] resp_open_r;
  logic [WR_STREAMS-1:0][COUNT_W-1:0] b_open_r;
  logic [WR_STREAMS-1:0][COUNT_W-1:0] id_open_r;
  logic [WR_STREAMS-1:0][  TAG_W-1:0] cmd_beats_r;

  assign cmd_fire   = i_cmd_valid & cmd_ready;
  assign data_fire  = i_data_valid & data_ready;
  assign cmd_any    = (cmd_fire != '0);
  assign aw_fire    = awvalid && i_awready;
  assign w_fire     = wvalid && i_wready;
  assign wlast_fire = w_fire && wlast;
  assign b_fire     = i_bvalid && bready;

  always_comb begin
    cmd_stream = '0;
    for (int stream = 0; stream < WR_STREAMS; stream++) begin
      if (cmd_fire[stream]) cmd_stream = STREAM_W'(stream);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r   <= '0;
      w_open_r    <= '0;
      port_open_r <= '0;
      resp_open_r <= '0;
      b_open_r    <= '0;
      id_open_r   <= '0;
      cmd_beats_r <= '0;
      data_seq_r  <= '0;
    end else begin
      aw_open_r   <= aw_open_r + COUNT_W'(cmd_any) - COUNT_W'(aw_fire);
      w_open_r    <= w_open_r + COUNT_W'(cmd_any) - COUNT_W'(wlast_fire);
      port_open_r <= port_open_r + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
      for (int stream = 0; stream < WR_STREAMS; stream++) begin
        resp_open_r[stream] <= resp_open_r[stream] + COUNT_W'(cmd_fire[stream])
                             - COUNT_W'(resp_valid[stream]);
        b_open_r[stream] <= b_open_r[stream] + COUNT_W'(cmd_fire[stream])
                          - COUNT_W'(b_fire && (i_bid == ID_W'(stream)));
        id_open_r[stream] <= id_open_r[stream] + COUNT_W'(aw_fire && (awid == ID_W'(stream)))
                           - COUNT_W'(b_fire && (i_bid == ID_W'(stream)));
        if (cmd_fire[stream]) begin
          cmd_beats_r[stream] <= cmd_beats_r[stream] + TAG_W'(wr_cmd[stream].beats_m1) + 1'b1;
        end
        if (data_fire[stream]) data_seq_r[stream] <= data_seq_r[stream] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watched command
  // ---------------------------------------------------------------------------

  // One accepted command, chosen by i_watch, is followed to the AW channel, to
  // the W channel and to its response. The counts of earlier work still ahead
  // of it are taken at acceptance.
  logic                   watch_used_r;
  logic                   watch_aw_r;
  logic                   watch_w_r;
  logic                   watch_b_r;
  logic                   watch_resp_r;
  logic [   STREAM_W-1:0] watch_stream_r;
  logic [BEAT_ADDR_W-1:0] watch_addr_r;
  logic [            1:0] watch_beats_m1_r;
  logic [      JOB_W-1:0] watch_job_r;
  logic [      TAG_W-1:0] watch_first_r;
  logic [            1:0] watch_beat_r;
  logic [    COUNT_W-1:0] aw_ahead_r;
  logic [    COUNT_W-1:0] w_ahead_r;
  logic [    COUNT_W-1:0] b_ahead_r;
  logic [    COUNT_W-1:0] resp_ahead_r;
  logic                   watch_b_seen_r;
  logic                   watch_b_err_r;
  logic                   watch_start;
  logic                   watch_b_fire;
  logic                   watch_resp_fire;

  assign watch_start = cmd_any && i_watch && !watch_used_r;
  assign watch_b_fire    = watch_b_r && b_fire && (i_bid == ID_W'(watch_stream_r)) && (b_ahead_r == '0);
  assign watch_resp_fire = watch_resp_r && resp_valid[watch_stream_r] && (resp_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_used_r   <= 1'b0;
      watch_aw_r     <= 1'b0;
      watch_w_r      <= 1'b0;
      watch_b_r      <= 1'b0;
      watch_resp_r   <= 1'b0;
      watch_b_seen_r <= 1'b0;
      watch_beat_r   <= '0;
    end else if (watch_start) begin
      watch_used_r <= 1'b1;
      watch_aw_r   <= 1'b1;
      watch_w_r    <= 1'b1;
      watch_b_r    <= 1'b1;
      watch_resp_r <= 1'b1;
      aw_ahead_r   <= aw_open_r - COUNT_W'(aw_fire);
      w_ahead_r    <= w_open_r - COUNT_W'(wlast_fire);
      b_ahead_r    <= b_open_r[cmd_stream] - COUNT_W'(b_fire && (i_bid == ID_W'(cmd_stream)));
      resp_ahead_r <= resp_open_r[cmd_stream] - COUNT_W'(resp_valid[cmd_stream]);
    end else begin
      // Address
      if (watch_aw_r && aw_fire) begin
        if (aw_ahead_r == '0) watch_aw_r <= 1'b0;
        else aw_ahead_r <= aw_ahead_r - 1'b1;
      end

      // Data
      if (watch_w_r && w_fire) begin
        if (w_ahead_r != '0) begin
          if (wlast) w_ahead_r <= w_ahead_r - 1'b1;
        end else if (wlast) begin
          watch_w_r <= 1'b0;
        end else begin
          watch_beat_r <= watch_beat_r + 1'b1;
        end
      end

      // Response at the port
      if (watch_b_r && b_fire && (i_bid == ID_W'(watch_stream_r))) begin
        if (b_ahead_r == '0) watch_b_r <= 1'b0;
        else b_ahead_r <= b_ahead_r - 1'b1;
      end
      if (watch_b_fire) watch_b_seen_r <= 1'b1;

      // Response to the client
      if (watch_resp_r && resp_valid[watch_stream_r]) begin
        if (resp_ahead_r == '0) watch_resp_r <= 1'b0;
        else resp_ahead_r <= resp_ahead_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (watch_start) begin
      watch_stream_r   <= cmd_stream;
      watch_addr_r     <= wr_cmd[cmd_stream].addr[ADDR_W-1:BEAT_SHIFT];
      watch_beats_m1_r <= wr_cmd[cmd_stream].beats_m1;
      watch_job_r      <= wr_cmd[cmd_stream].job;
      watch_first_r    <= cmd_beats_r[cmd_stream];
    end
    if (watch_b_fire) watch_b_err_r <= i_bresp[1];
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  // Only an initial value can mark the first step of a formal trace
  /* verilator lint_off PROCASSINIT */
  logic started_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) started_r <= 1'b1;

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  if (FULL_SIZE) begin : g_full_env
    // A response needs an open burst. Its ID and the client commands are left
    // free, which covers every client and every order of responses.
    m_b_after_aw :
    assume property (@(posedge i_clk) !i_bvalid || (port_open_r != '0));
  end else begin : g_reduced_env
    // Bursts stay inside one line
    for (genvar stream = 0; stream < WR_STREAMS; stream++) begin : g_cmd_rule
      m_cmd_in_line :
      assume property (@(posedge i_clk)
          ({1'b0, wr_cmd[stream].addr[LINE_SHIFT-1:BEAT_SHIFT]} + {1'b0, wr_cmd[stream].beats_m1})
          < 3'(LINE_BEATS));
    end

    // Streams outside ACTIVE stay quiet, and the line addresses use only their
    // low LINE_FREE_W bits, to keep the solver within the time budget.
    m_active :
    assume property (@(posedge i_clk) (i_cmd_valid & ~ACTIVE) == '0);

    for (genvar stream = 0; stream < WR_STREAMS; stream++) begin : g_line_rule
      m_line_small :
      assume property (@(posedge i_clk)
          (wr_cmd[stream].addr[ADDR_W-1:LINE_SHIFT] >> LINE_FREE_W) == '0);
    end

    // A response comes only for a burst whose address has been taken
    m_b_known :
    assume property (@(posedge i_clk) !i_bvalid || ((i_bid < ID_W'(WR_STREAMS))
        && (id_open_r[STREAM_W'(i_bid)] != '0)));
  end

  // ---------------------------------------------------------------------------
  // Limit
  // ---------------------------------------------------------------------------

  // Outstanding bursts at the port
  a_write_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_open_r <= COUNT_W'(MAX_WR_OUT));

  // ---------------------------------------------------------------------------
  // Size-independent invariants
  // ---------------------------------------------------------------------------

  if (FULL_SIZE) begin : g_full_check
    // Commands taken and not yet retired are the bursts at the port, those
    // still in the address skid and the response in the retire register. Every
    // taken command holds one tag, and a retire frees at most one.
    logic [COUNT_W-1:0] skid_count;
    logic [COUNT_W-1:0] taken_open;
    logic [COUNT_W-1:0] free_count;

    assign skid_count = COUNT_W'(u_dut.u_aw_skid.main_valid_r) + COUNT_W'(u_dut.u_aw_skid.skid_valid_r);
    assign taken_open = COUNT_W'(u_dut.out_count_r);
    assign free_count = COUNT_W'($countones(u_dut.free_r));

    a_taken_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        taken_open == (port_open_r + skid_count + COUNT_W'(u_dut.b_valid_r)));

    a_tags_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (taken_open + free_count) <= COUNT_W'(MAX_WR_OUT));
  end

  // ---------------------------------------------------------------------------
  // Order and response routing
  // ---------------------------------------------------------------------------

  if (!FULL_SIZE) begin : g_order_check
    logic [TAG_W-1:0] expect_seq;
    logic             cmd_onehot;
    logic             resp_onehot;

    assign expect_seq  = watch_first_r + TAG_W'(watch_beat_r);
    assign cmd_onehot  = ((cmd_fire & (cmd_fire - 1'b1)) == '0);
    assign resp_onehot = ((resp_valid & (resp_valid - 1'b1)) == '0);

    a_cmd_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_onehot);

    // The watched burst is the address that follows the ones taken before it
    a_aw_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(watch_aw_r && (aw_ahead_r == '0) && awvalid && !((awid == ID_W'(watch_stream_r))
        && (awaddr[ADDR_W-1:BEAT_SHIFT] == watch_addr_r) && (awlen == 8'(watch_beats_m1_r)))));

    // Its beats follow the bursts taken before it, whole and in client order
    a_w_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(watch_w_r && (w_ahead_r == '0) && wvalid && !((wdata[TAG_W-1:0] == TAG_W'(watch_stream_r))
        && (wdata[2*TAG_W-1:TAG_W] == expect_seq) && (wlast == (watch_beat_r == watch_beats_m1_r)))));

    // Its response reaches its own stream after the responses before it
    a_resp_after_b :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(watch_resp_fire && !watch_b_seen_r));

    a_resp_err :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(watch_resp_fire && (resp_err[watch_stream_r] != watch_b_err_r)));

    a_err_report :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(watch_resp_fire && watch_b_err_r && !(err_valid && err.is_write
        && (err.stream == watch_stream_r) && (err.job == watch_job_r)
        && (err.addr[ADDR_W-1:BEAT_SHIFT] == watch_addr_r))));

    a_resp_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) resp_onehot);

    a_err_with_resp :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) err_valid == (resp_err != '0));

    for (genvar stream = 0; stream < WR_STREAMS; stream++) begin : g_stream_check
      a_inflight :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          COUNT_W'(inflight[stream]) == (resp_open_r[stream] - COUNT_W'(resp_valid[stream])));

      a_resp_expected :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(resp_valid[stream] && (resp_open_r[stream] == '0)));
    end

    a_aw_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(awvalid && !((awaddr[BEAT_SHIFT-1:0] == '0) && (awlen < 8'(LINE_BEATS))
        && (({1'b0, awaddr[LINE_SHIFT-1:BEAT_SHIFT]} + {1'b0, awlen[1:0]}) < 3'(LINE_BEATS)))));

    a_bready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) bready);

    // Reachability
    c_write_limit :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) port_open_r == COUNT_W'(MAX_WR_OUT));

    c_watch_error :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) watch_resp_fire && watch_b_err_r);
  end

endmodule
