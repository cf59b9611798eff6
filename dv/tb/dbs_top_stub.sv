// =============================================================================
// dbs_top_stub.sv
// Port-only stand-in for dbs_top
// =============================================================================

// Stands in for the engine so that the testbench builds without it. Every
// output is tied low, so no job completes and every test fails.

// The stand-in must carry the engine's own module name and parameters
/* verilator lint_off DECLFILENAME */
/* verilator lint_off VARHIDDEN */

module dbs_top
  import dbs_pkg::*;
#(
    parameter int unsigned ADDR_W = 48,
    parameter int unsigned ID_W   = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite register slave
    input  logic        i_s_axil_awvalid,
    output logic        o_s_axil_awready,
    input  logic [11:0] i_s_axil_awaddr,
    input  logic [ 2:0] i_s_axil_awprot,
    input  logic        i_s_axil_wvalid,
    output logic        o_s_axil_wready,
    input  logic [31:0] i_s_axil_wdata,
    input  logic [ 3:0] i_s_axil_wstrb,
    output logic        o_s_axil_bvalid,
    input  logic        i_s_axil_bready,
    output logic [ 1:0] o_s_axil_bresp,
    input  logic        i_s_axil_arvalid,
    output logic        o_s_axil_arready,
    input  logic [11:0] i_s_axil_araddr,
    input  logic [ 2:0] i_s_axil_arprot,
    output logic        o_s_axil_rvalid,
    input  logic        i_s_axil_rready,
    output logic [31:0] o_s_axil_rdata,
    output logic [ 1:0] o_s_axil_rresp,

    // AXI4 memory master
    output logic              o_m_axi_awvalid,
    input  logic              i_m_axi_awready,
    output logic [  ID_W-1:0] o_m_axi_awid,
    output logic [ADDR_W-1:0] o_m_axi_awaddr,
    output logic [       7:0] o_m_axi_awlen,
    output logic [       2:0] o_m_axi_awsize,
    output logic [       1:0] o_m_axi_awburst,
    output logic              o_m_axi_awlock,
    output logic [       3:0] o_m_axi_awcache,
    output logic [       2:0] o_m_axi_awprot,
    output logic [       3:0] o_m_axi_awqos,
    output logic              o_m_axi_wvalid,
    input  logic              i_m_axi_wready,
    output logic [     255:0] o_m_axi_wdata,
    output logic [      31:0] o_m_axi_wstrb,
    output logic              o_m_axi_wlast,
    input  logic              i_m_axi_bvalid,
    output logic              o_m_axi_bready,
    input  logic [  ID_W-1:0] i_m_axi_bid,
    input  logic [       1:0] i_m_axi_bresp,
    output logic              o_m_axi_arvalid,
    input  logic              i_m_axi_arready,
    output logic [  ID_W-1:0] o_m_axi_arid,
    output logic [ADDR_W-1:0] o_m_axi_araddr,
    output logic [       7:0] o_m_axi_arlen,
    output logic [       2:0] o_m_axi_arsize,
    output logic [       1:0] o_m_axi_arburst,
    output logic              o_m_axi_arlock,
    output logic [       3:0] o_m_axi_arcache,
    output logic [       2:0] o_m_axi_arprot,
    output logic [       3:0] o_m_axi_arqos,
    input  logic              i_m_axi_rvalid,
    output logic              o_m_axi_rready,
    input  logic [  ID_W-1:0] i_m_axi_rid,
    input  logic [     255:0] i_m_axi_rdata,
    input  logic [       1:0] i_m_axi_rresp,
    input  logic              i_m_axi_rlast,

    output logic o_irq
);


  assign o_s_axil_awready = '0;
  assign o_s_axil_wready = '0;
  assign o_s_axil_bvalid = '0;
  assign o_s_axil_bresp = '0;
  assign o_s_axil_arready = '0;
  assign o_s_axil_rvalid = '0;
  assign o_s_axil_rdata = '0;
  assign o_s_axil_rresp = '0;
  assign o_m_axi_awvalid = '0;
  assign o_m_axi_awid = '0;
  assign o_m_axi_awaddr = '0;
  assign o_m_axi_awlen = '0;
  assign o_m_axi_awsize = '0;
  assign o_m_axi_awburst = '0;
  assign o_m_axi_awlock = '0;
  assign o_m_axi_awcache = '0;
  assign o_m_axi_awprot = '0;
  assign o_m_axi_awqos = '0;
  assign o_m_axi_wvalid = '0;
  assign o_m_axi_wdata = '0;
  assign o_m_axi_wstrb = '0;
  assign o_m_axi_wlast = '0;
  assign o_m_axi_bready = '0;
  assign o_m_axi_arvalid = '0;
  assign o_m_axi_arid = '0;
  assign o_m_axi_araddr = '0;
  assign o_m_axi_arlen = '0;
  assign o_m_axi_arsize = '0;
  assign o_m_axi_arburst = '0;
  assign o_m_axi_arlock = '0;
  assign o_m_axi_arcache = '0;
  assign o_m_axi_arprot = '0;
  assign o_m_axi_arqos = '0;
  assign o_m_axi_rready = '0;
  assign o_irq = '0;

  // Inputs are left unread on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = ^{i_clk, i_rst_n, i_s_axil_awvalid, i_s_axil_awaddr, i_s_axil_awprot,
                  i_s_axil_wvalid, i_s_axil_wdata, i_s_axil_wstrb, i_s_axil_bready,
                  i_s_axil_arvalid, i_s_axil_araddr, i_s_axil_arprot, i_s_axil_rready,
                  i_m_axi_awready, i_m_axi_wready, i_m_axi_bvalid, i_m_axi_bid, i_m_axi_bresp,
                  i_m_axi_arready, i_m_axi_rvalid, i_m_axi_rid, i_m_axi_rdata, i_m_axi_rresp,
                  i_m_axi_rlast};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
