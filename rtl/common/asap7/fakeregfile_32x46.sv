// =============================================================================
// fakeregfile_32x46.sv
// Simulation model of the fakeregfile_32x46 macro
// =============================================================================

// Pin names follow the macro LEF.
module fakeregfile_32x46 (
    input logic rclk,
    input logic ren_in,
    input logic [4:0] raddr_in,
    output logic [45:0] rdata_out,
    input logic wclk,
    input logic wen_in,
    input logic [4:0] waddr_in,
    input logic [45:0] wdata_in,
    input logic [45:0] wmask_in
);

  dbs_asap7_regfile_model #(
      .DEPTH(32),
      .WIDTH(46)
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
