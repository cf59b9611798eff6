// =============================================================================
// dbs_fifo_formal.sv
// Formal harness of the FIFO
// =============================================================================

module dbs_fifo_formal #(
    parameter  int WIDTH   = 4,
    parameter  int DEPTH   = 3,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_in_valid,
    input logic [WIDTH-1:0] i_in_data,
    input logic             i_out_ready,
    input logic             i_watch
);

  localparam int SAMPLE_W = 3;

  // Two low bits and the top bit stand for the word, so the wide RAM-backed
  // build keeps few state bits once the unobserved columns are removed.
  function automatic logic [SAMPLE_W-1:0] sample (input logic [WIDTH-1:0] data);
    return {data[WIDTH-1], data[1:0]};
  endfunction

  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;
  logic               push;
  logic               pop;

  dbs_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_in_valid),
      .o_in_ready (in_ready),
      .i_in_data  (i_in_data),
      .o_out_valid(out_valid),
      .i_out_ready(i_out_ready),
      .o_out_data (out_data),
      .o_count    (count)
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

  logic [   COUNT_W:0] model_count_r;
  logic                hold_r;
  logic [SAMPLE_W-1:0] hold_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_count_r <= '0;
      hold_r        <= 1'b0;
    end else begin
      model_count_r <= model_count_r + (COUNT_W + 1)'(push) - (COUNT_W + 1)'(pop);
      hold_r        <= out_valid && !i_out_ready;
    end
    hold_data_r <= sample (out_data);
  end

  // ---------------------------------------------------------------------------
  // Watched word
  // ---------------------------------------------------------------------------

  // One word of the input, chosen by i_watch, is followed through the FIFO
  // with the number of words still ahead of it. Any word can be chosen and
  // its data is free, so loss, duplication and reordering all show up at the
  // head as a mismatch.
  logic                watch_in_r;
  logic                watch_done_r;
  logic [ COUNT_W-1:0] ahead_r;
  logic [SAMPLE_W-1:0] watch_data_r;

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
      ahead_r    <= count - COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!watch_in_r && push && i_watch) watch_data_r <= sample (i_in_data);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  a_watch_at_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(watch_in_r && (ahead_r == '0) && !(out_valid && (sample(
      out_data
  ) == watch_data_r))));

  a_watch_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(watch_in_r && (ahead_r >= count)));

  a_count_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) model_count_r == (COUNT_W + 1)'(count));

  if (DEPTH + 1 < 2 ** COUNT_W) begin : g_count_bound
    a_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count <= COUNT_W'(DEPTH));
  end

  a_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_ready == (count != COUNT_W'(DEPTH)));

  a_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid == (count != '0));

  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hold_r && !(out_valid && (sample (
      out_data
  ) == hold_data_r))));

endmodule
