// =============================================================================
// dbs_skid.sv
// Two-entry skid buffer registering both handshake directions
// =============================================================================

module dbs_skid #(
    parameter int WIDTH = 32
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_in_valid,
    output logic             o_in_ready,
    input  logic [WIDTH-1:0] i_in_data,
    output logic             o_out_valid,
    input  logic             i_out_ready,
    output logic [WIDTH-1:0] o_out_data
);

  logic             main_valid_r;
  logic [WIDTH-1:0] main_data_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_data_r;
  logic             push;
  logic             main_free;

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------

  assign o_in_ready  = !skid_valid_r;
  assign o_out_valid = main_valid_r;
  assign o_out_data  = main_data_r;
  assign push        = i_in_valid && o_in_ready;
  assign main_free   = !main_valid_r || i_out_ready;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      main_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (main_free) begin
        main_valid_r <= skid_valid_r || push;
        skid_valid_r <= 1'b0;
      end else if (push) begin
        skid_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (main_free) begin
      main_data_r <= skid_valid_r ? skid_data_r : i_in_data;
    end else if (push) begin
      skid_data_r <= i_in_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_skid_needs_main :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> main_valid_r);

  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_out_valid && !i_out_ready) |=> (o_out_valid && $stable(
      o_out_data
  )));

  a_no_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push && !main_free) |=> skid_valid_r);
`endif

endmodule
