// =============================================================================
// dbs_mem_write_full_formal.sv
// Formal harness of the write limit at full size
// =============================================================================

module dbs_mem_write_full_formal
  import dbs_pkg::*;
#(
    parameter int unsigned ID_W = 4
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
    input logic     [           1:0] i_bresp
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned TAGS = MAX_WR_OUT;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [WR_STREAMS-1:0]               cmd_ready;
  logic     [WR_STREAMS-1:0]               data_ready;
  logic     [WR_STREAMS-1:0]               resp_valid;
  logic     [WR_STREAMS-1:0]               resp_err;
  logic     [WR_STREAMS-1:0][WR_CNT_W-1:0] inflight;
  logic                                    err_valid;
  mem_err_t                                err;
  logic     [      JOBS-1:0]               job_busy;
  logic                                    idle;
  logic     [      ID_W-1:0]               awid;
  logic     [    ADDR_W-1:0]               awaddr;
  logic     [           7:0]               awlen;
  logic                                    wvalid;
  logic     [    DATA_W-1:0]               wdata;
  logic     [    STRB_W-1:0]               wstrb;
  logic                                    wlast;
  logic                                    bready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    awvalid;

  dbs_mem_write #(
      .AXI_ADDR_W(ADDR_W),
      .ID_W      (ID_W)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_cmd_valid (i_cmd_valid),
      .o_wr_cmd_ready (cmd_ready),
      .i_wr_cmd       (i_cmd),
      .i_wr_data_valid(i_data_valid),
      .o_wr_data_ready(data_ready),
      .i_wr_data      (i_data),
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
  // Bursts open at the port
  // ---------------------------------------------------------------------------
  logic               aw_fire;
  logic               b_fire;
  logic [COUNT_W-1:0] port_open_r;

  assign aw_fire = awvalid && i_awready;
  assign b_fire  = i_bvalid && bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_open_r <= '0;
    end else begin
      port_open_r <= port_open_r + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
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

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // A response needs an open burst. Its ID and the client commands are left
  // free, which covers every client and every order of responses.
  m_b_after_aw :
  assume property (@(posedge i_clk) !i_bvalid || (port_open_r != '0));

  // ---------------------------------------------------------------------------
  // Size-independent invariants
  // ---------------------------------------------------------------------------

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
      (taken_open + free_count) <= COUNT_W'(TAGS));

  // ---------------------------------------------------------------------------
  // Limit
  // ---------------------------------------------------------------------------

  a_write_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_open_r <= COUNT_W'(MAX_WR_OUT));

endmodule
