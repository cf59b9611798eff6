// =============================================================================
// dbs_wait_bound.sv
// Assumed bound on one handshake wait
// =============================================================================

module dbs_wait_bound #(
    parameter int WAIT = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_waiting,
    input logic i_done
);

  localparam int unsigned WAIT_W = $clog2(WAIT + 1);

  logic [WAIT_W-1:0] count_r;

  // Cycles waited without an end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= (i_waiting && !i_done) ? count_r + 1'b1 : '0;
    end
  end

  // After WAIT such cycles in a row the wait ends in the next one. A cycle
  // without i_waiting starts the count again.
  m_ends :
  assume property (@(posedge i_clk) (count_r != WAIT_W'(WAIT)) || i_done);

endmodule
