// =============================================================================
// dbs_asap7_ram_tile.sv
// One ASAP7 single-port fakeram macro selected by size
// =============================================================================

module dbs_asap7_ram_tile #(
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

  // ---------------------------------------------------------------------------
  // Macro selection
  // ---------------------------------------------------------------------------

  if (DEPTH == 256 && WIDTH == 256) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else if (DEPTH == 64 && WIDTH == 256) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else if (DEPTH == 2048 && WIDTH == 39) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else if (DEPTH == 256 && WIDTH == 32) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else if (DEPTH == 256 && WIDTH == 34) begin : g_256x34
    fakeram7_256x34 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else if (DEPTH == 64 && WIDTH == 21) begin : g_64x21
    fakeram7_64x21 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else if (DEPTH == 64 && WIDTH == 25) begin : g_64x25
    fakeram7_64x25 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else if (DEPTH == 64 && WIDTH == 28) begin : g_64x28
    fakeram7_64x28 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else if (DEPTH == 256 && WIDTH == 128) begin : g_256x128
    fakeram_256x128 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else if (DEPTH == 256 && WIDTH == 64) begin : g_256x64
    fakeram_256x64 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else if (DEPTH == 32 && WIDTH == 46) begin : g_32x46
    fakeram_32x46 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else if (DEPTH == 512 && WIDTH == 8) begin : g_512x8
    fakeram_512x8 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else if (DEPTH == 64 && WIDTH == 20) begin : g_64x20
    fakeram_64x20 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else if (DEPTH == 64 && WIDTH == 22) begin : g_64x22
    fakeram_64x22 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else begin : g_unknown
    $error("dbs_asap7_ram_tile: no fakeram macro of this size");
  end

endmodule
