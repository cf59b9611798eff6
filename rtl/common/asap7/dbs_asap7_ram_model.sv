// =============================================================================
// dbs_asap7_ram_model.sv
// Behavioural core of the fakeram simulation models
// =============================================================================

module dbs_asap7_ram_model #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_wr,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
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
  // Port
  // ---------------------------------------------------------------------------

  always @(posedge i_clk) begin
    if (i_en && i_wr) mem_r[i_addr] <= i_wr_data;
  end

  // Every access returns the old word and the output holds while idle.
  always @(posedge i_clk) begin
    if (i_en) o_rd_data <= mem_r[i_addr];
  end

endmodule
