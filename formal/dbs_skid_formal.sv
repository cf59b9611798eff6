// =============================================================================
// dbs_skid_formal.sv
// Formal harness of the skid buffer
// =============================================================================

module dbs_skid_formal #(
    parameter int WIDTH = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_in_valid,
    input logic [WIDTH-1:0] i_in_data,
    input logic             i_out_ready,
    input logic             i_watch
);

  localparam int ENTRIES = 2;

  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  logic             push;
  logic             pop;

  dbs_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_in_valid),
      .o_in_ready (in_ready),
      .i_in_data  (i_in_data),
      .o_out_valid(out_valid),
      .i_out_ready(i_out_ready),
      .o_out_data (out_data)
  );

  assign push = i_in_valid && in_ready;
  assign pop  = out_valid && i_out_ready;

  // ---------------------------------------------------------------------------
  // Reset at the first step
  // ---------------------------------------------------------------------------

  // Only an initial value can mark the first step of a formal trace
  /* verilator lint_off PROCASSINIT */
  logic started_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) started_r <= 1'b1;

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // ---------------------------------------------------------------------------
  // Reference count and held output
  // ---------------------------------------------------------------------------

  logic [      1:0] model_count_r;
  logic             hold_r;
  logic [WIDTH-1:0] hold_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_count_r <= '0;
      hold_r        <= 1'b0;
    end else begin
      model_count_r <= model_count_r + 2'(push) - 2'(pop);
      hold_r        <= out_valid && !i_out_ready;
    end
    hold_data_r <= out_data;
  end

  // ---------------------------------------------------------------------------
  // Watched word
  // ---------------------------------------------------------------------------

  logic             watch_in_r;
  logic             watch_done_r;
  logic [      1:0] ahead_r;
  logic [WIDTH-1:0] watch_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_in_r   <= 1'b0;
      watch_done_r <= 1'b0;
      ahead_r      <= '0;
    end else if (watch_in_r) begin
      if (pop && (ahead_r == '0)) begin
        watch_in_r   <= 1'b0;
        watch_done_r <= 1'b1;
      end else if (pop) begin
        ahead_r <= ahead_r - 1'b1;
      end
    end else if (push && i_watch && !watch_done_r) begin
      watch_in_r <= 1'b1;
      ahead_r    <= model_count_r - 2'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!watch_in_r && push && i_watch) watch_data_r <= i_in_data;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  a_watch_at_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(watch_in_r && (ahead_r == '0) && !(out_valid && (out_data == watch_data_r))));

  a_watch_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(watch_in_r && (ahead_r >= model_count_r)));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) model_count_r <= 2'(ENTRIES));

  a_ready_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_ready == (model_count_r < 2'(ENTRIES)));

  a_valid_when_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid == (model_count_r != '0));

  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(hold_r && !(out_valid && (out_data == hold_data_r))));

endmodule
