// =============================================================================
// dbs_sched_layout.sv
// Scratch array and slot addresses from the configuration
// =============================================================================

module dbs_sched_layout
  import dbs_pkg::*;
#(
    parameter int unsigned SLOTS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [ ADDR_W-1:0] i_scratch_base,
    input logic [BCODE_W-1:0] i_scratch_block,

    output logic                                       o_ready,
    output logic [BCODE_W-1:0]                         o_block_code,
    output logic [ ADDR_W-1:0]                         o_array_a,
    output logic [ ADDR_W-1:0]                         o_array_b,
    output logic [  SLOTS-1:0][ADDR_W-1:0]             o_l_buf,
    output logic [  SLOTS-1:0][ LANES-1:1][ADDR_W-1:0] o_area,
    output logic [  LEN_W-1:0]                         o_area_bytes
);

  localparam int unsigned PAGE_BYTES = 1 << PAGE_SHIFT;
  localparam int unsigned SETTLE_W = 3;

  function automatic logic [ADDR_W-1:0] page_round(input logic [ADDR_W-1:0] bytes);
    return (bytes + ADDR_W'(PAGE_BYTES - 1)) & ~ADDR_W'(PAGE_BYTES - 1);
  endfunction

  logic [  ADDR_W-1:0]                         base_r;
  logic [ BCODE_W-1:0]                         code_r;
  logic [  ADDR_W-1:0]                         bmax_r;
  logic [  ADDR_W-1:0]                         array_b_r;
  logic [  ADDR_W-1:0]                         slot0_r;
  logic [  ADDR_W-1:0]                         l_round_r;
  logic [  ADDR_W-1:0]                         h_round_r;
  logic [  ADDR_W-1:0]                         slot_size_r;
  logic [   SLOTS-1:0][ADDR_W-1:0]             l_buf_r;
  logic [   SLOTS-1:0][ LANES-1:1][ADDR_W-1:0] area_r;
  logic [SETTLE_W-1:0]                         settle_r;

  // ---------------------------------------------------------------------------
  // Offsets, by shifts and adds only
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    base_r      <= i_scratch_base;
    code_r      <= i_scratch_block;
    bmax_r      <= ADDR_W'(1 << MIN_BLOCK_SHIFT) << code_r;
    array_b_r   <= base_r + (bmax_r << 3);
    slot0_r     <= base_r + (bmax_r << 4);
    l_round_r   <= page_round(bmax_r);
    h_round_r   <= page_round(bmax_r >> 1);
    slot_size_r <= l_round_r + h_round_r + (h_round_r << 1);
    l_buf_r[0]  <= slot0_r;
    for (int s = 1; s < SLOTS; s++) begin
      l_buf_r[s] <= l_buf_r[s-1] + slot_size_r;
    end
    for (int s = 0; s < SLOTS; s++) begin
      area_r[s][1] <= l_buf_r[s] + l_round_r;
      area_r[s][2] <= l_buf_r[s] + l_round_r + h_round_r;
      area_r[s][3] <= l_buf_r[s] + l_round_r + (h_round_r << 1);
    end
  end

  // The pipeline takes a few cycles to follow a new configuration
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '1;
    end else if (i_scratch_base != base_r || i_scratch_block != code_r) begin
      settle_r <= '1;
    end else if (settle_r != '0) begin
      settle_r <= settle_r - 1'b1;
    end
  end

  assign o_ready      = (settle_r == '0);
  assign o_block_code = code_r;
  assign o_array_a    = base_r;
  assign o_array_b    = array_b_r;
  assign o_l_buf      = l_buf_r;
  assign o_area       = area_r;
  assign o_area_bytes = LEN_W'(h_round_r);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_base_page_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ready |-> o_array_a[PAGE_SHIFT-1:0] == '0);

  a_slots_page_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ready |-> o_l_buf[SLOTS-1][PAGE_SHIFT-1:0] == '0 && o_area[SLOTS-1][3][PAGE_SHIFT-1:0] == '0);
`endif

endmodule
