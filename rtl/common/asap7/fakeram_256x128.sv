// =============================================================================
// fakeram_256x128.sv
// Simulation model of the fakeram_256x128 macro
// =============================================================================

// Pin names follow the macro LEF.
module fakeram_256x128 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  dbs_asap7_ram_model #(
      .DEPTH(256),
      .WIDTH(128)
  ) u_model (
      .i_clk    (clk),
      .i_en     (ce_in),
      .i_wr     (we_in),
      .i_addr   (addr_in),
      .i_wr_data(wd_in),
      .o_rd_data(rd_out)
  );

endmodule
