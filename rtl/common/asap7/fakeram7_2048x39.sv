// =============================================================================
// fakeram7_2048x39.sv
// Simulation model of the fakeram7_2048x39 macro
// =============================================================================

// Pin names follow the macro LEF.
module fakeram7_2048x39 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [10:0] addr_in,
    input logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  dbs_asap7_ram_model #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_model (
      .i_clk    (clk),
      .i_en     (ce_in),
      .i_wr     (we_in),
      .i_addr   (addr_in),
      .i_wr_data(wd_in),
      .o_rd_data(rd_out)
  );

endmodule
