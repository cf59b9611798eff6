// =============================================================================
// dbs_asap7_regfile_model.sv
// Behavioural core of the fakeregfile simulation models
// =============================================================================

module dbs_asap7_regfile_model #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_rd_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic [ WIDTH-1:0] i_wr_mask
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  // ---------------------------------------------------------------------------
  // Random start
  // ---------------------------------------------------------------------------

  initial begin
    logic [WIDTH-1:0] fill;
    for (int word = 0; word < DEPTH; word++) begin
      for (int part = 0; part < WIDTH; part += 32) fill = WIDTH'({fill, $urandom});
      mem_r[word] = fill;
    end
  end

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  always @(posedge i_wr_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= (mem_r[i_wr_addr] & ~i_wr_mask) | (i_wr_data & i_wr_mask);
    end
  end

  // The output holds while the read enable is low.
  always @(posedge i_rd_clk) begin
    if (i_rd_en) o_rd_data <= mem_r[i_rd_addr];
  end

endmodule
