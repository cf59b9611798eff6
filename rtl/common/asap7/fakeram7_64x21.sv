// =============================================================================
// fakeram7_64x21.sv
// Simulation model of the fakeram7_64x21 macro
// =============================================================================

// Pin names follow the macro LEF.
module fakeram7_64x21 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [5:0] addr_in,
    input logic [20:0] wd_in,
    output logic [20:0] rd_out
);

  dbs_asap7_ram_model #(
      .DEPTH(64),
      .WIDTH(21)
  ) u_model (
      .i_clk    (clk),
      .i_en     (ce_in),
      .i_wr     (we_in),
      .i_addr   (addr_in),
      .i_wr_data(wd_in),
      .o_rd_data(rd_out)
  );

endmodule
