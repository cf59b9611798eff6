// =============================================================================
// dbs_rr_arb_formal.sv
// Formal harness of the round-robin arbiter
// =============================================================================

module dbs_rr_arb_formal #(
    parameter  int N       = 4,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic [N-1:0] i_req,
    input logic         i_accept
);

  localparam int WAIT_W = $clog2(N + 1);

  logic [      N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic               any;
  logic [      N-1:0] grant_low;

  dbs_rr_arb #(
      .N(N)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (i_req),
      .i_accept     (i_accept),
      .o_grant      (grant),
      .o_grant_index(grant_index),
      .o_any        (any)
  );

  assign grant_low = grant & (grant - 1'b1);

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

  // Users accept only when something is requested
  m_accept_with_request :
  assume property (@(posedge i_clk) !(i_accept && !any));

  // ---------------------------------------------------------------------------
  // Waiting time
  // ---------------------------------------------------------------------------

  // Each requester counts the grants taken by others while it is held
  // high, which bounds its wait as a safety property.
  logic [N-1:0][WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int index = 0; index < N; index++) begin
        if (!i_req[index] || (grant[index] && i_accept)) begin
          wait_r[index] <= '0;
        end else if (i_accept) begin
          wait_r[index] <= wait_r[index] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_low == '0);

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~i_req) == '0);

  a_grant_when_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) any == (i_req != '0));

  a_any_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) any == (grant != '0));

  a_index_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(any && !grant[grant_index]));

  for (genvar index = 0; index < N; index++) begin : g_wait
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[index] < WAIT_W'(N));
  end

endmodule
