// =============================================================================
// dbs_rr_arb.sv
// Round-robin arbiter with combinational grant
// =============================================================================

module dbs_rr_arb #(
    parameter  int N       = 4,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [      N-1:0] i_req,
    input  logic               i_accept,
    output logic [      N-1:0] o_grant,
    output logic [INDEX_W-1:0] o_grant_index,
    output logic               o_any
);

  logic [N-1:0] mask_r;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------

  // Requesters at or above the pointer win first, the rest wrap around.
  assign masked_req   = i_req & mask_r;
  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant  = i_req & (~i_req + 1'b1);
  assign o_grant      = (masked_req != '0) ? masked_grant : plain_grant;
  assign o_any        = (i_req != '0);

  always_comb begin
    o_grant_index = '0;
    for (int index = 0; index < N; index++) begin
      if (o_grant[index]) o_grant_index = o_grant_index | INDEX_W'(index);
    end
  end

  // ---------------------------------------------------------------------------
  // Priority pointer
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_accept && o_any) begin
      mask_r <= ~(o_grant | (o_grant - 1'b1));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

  a_grant_when_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_any == (o_grant != '0));

  a_accept_needs_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> o_any);
`endif

endmodule
