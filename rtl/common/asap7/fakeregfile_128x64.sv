// =============================================================================
// fakeregfile_128x64.sv
// Simulation model of the fakeregfile_128x64 macro
// =============================================================================

// Pin names follow the macro LEF.
module fakeregfile_128x64 (
    input logic rclk,
    input logic ren_in,
    input logic [6:0] raddr_in,
    output logic [63:0] rdata_out,
    input logic wclk,
    input logic wen_in,
    input logic [6:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in
);

  dbs_asap7_regfile_model #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_model (
      .i_rd_clk (rclk),
      .i_rd_en  (ren_in),
      .i_rd_addr(raddr_in),
      .o_rd_data(rdata_out),
      .i_wr_clk (wclk),
      .i_wr_en  (wen_in),
      .i_wr_addr(waddr_in),
      .i_wr_data(wdata_in),
      .i_wr_mask(wmask_in)
  );

endmodule
