// =============================================================================
// dbs_range_encoder_formal.sv
// Formal harness of the range encoder byte emitter
// =============================================================================

module dbs_range_encoder_formal
  import dbs_pkg::*;
#(
    parameter  int unsigned CONTEXTS = 99,
    localparam int unsigned CTX_W    = $clog2(CONTEXTS)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic             i_end,
    input logic [CTX_W-1:0] i_ctx,
    input logic             i_bit,
    input logic             i_reset,
    input logic             i_ready
);

  localparam int unsigned TOTAL_W = 40;

  /* verilator lint_off UNUSEDSIGNAL */
  logic        ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        out_valid;
  logic [ 1:0] out_count;
  // Byte values and the end flag are not part of this check
  /* verilator lint_off UNUSEDSIGNAL */
  logic [15:0] out_data;
  logic        out_last;
  /* verilator lint_on UNUSEDSIGNAL */

  dbs_range_encoder #(
      .CONTEXTS(CONTEXTS)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(ready),
      .i_end  (i_end),
      .i_ctx  (i_ctx),
      .i_bit  (i_bit),
      .i_reset(i_reset),
      .o_valid(out_valid),
      .i_ready(i_ready),
      .o_count(out_count),
      .o_data (out_data),
      .o_last (out_last)
  );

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

  // The event FIFO output is cut to free values by the job script, so every
  // sequence of shift events is tried. A first byte that carries always
  // resolves the pending bytes, as the range stage forms it.
  m_carry_resolves :
  assume property (@(posedge i_clk) !(u_dut.first_carry && !u_dut.first_resolve));

  // ---------------------------------------------------------------------------
  // Byte counts
  // ---------------------------------------------------------------------------

  // Every shifted byte is either written out or still held: the cached byte
  // and the 0xFF run (pending_r), or the head, run and tail of the byte
  // drain. The cached byte of a fresh substream counts as one shifted byte.
  logic [TOTAL_W-1:0] shifted_r;
  logic [TOTAL_W-1:0] written_r;
  logic [TOTAL_W-1:0] held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shifted_r <= TOTAL_W'(1);
      written_r <= '0;
    end else begin
      if (u_dut.event_pop) shifted_r <= shifted_r + TOTAL_W'(1) + TOTAL_W'(u_dut.second_present);
      if (out_valid && i_ready) written_r <= written_r + TOTAL_W'(out_count);
    end
  end

  assign held = TOTAL_W'(u_dut.pending_r) + TOTAL_W'(u_dut.head_valid_r) + TOTAL_W'(u_dut.repeat_r)
              + TOTAL_W'(u_dut.tail_valid_r);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // A substream is far shorter than 2^31 bytes, which keeps the 32-bit
  // pending count from wrapping in the unreachable states of the induction.
  m_substream_length :
  assume property (@(posedge i_clk) shifted_r < (TOTAL_W'(1) << 31));

  a_no_byte_invented :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) written_r <= shifted_r);

  a_no_byte_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) written_r + held == shifted_r);

  a_cache_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.pending_r != '0);

  a_count_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(out_valid && (out_count == '0)));

endmodule
