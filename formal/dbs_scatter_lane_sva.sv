// =============================================================================
// dbs_scatter_lane_sva.sv
// Scatter lane slot and pointer checks, bound in
// =============================================================================

// The checker sits with its bind statement, so a testbench adds one file.
/* verilator lint_off DECLFILENAME */

module dbs_scatter_lane_sva
  import dbs_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic     [       2:0]            i_pass,
    input logic     [ADDR_W-1:0]            i_out_base,
    input logic     [   LANES:0][BLK_W-1:0] i_quarter_start,
    input logic                             i_start,
    input logic                             i_stop,
    input logic                             o_done,
    input logic                             i_table_valid,
    input logic     [ SYM_W-1:0]            i_table_bucket,
    input logic     [ BLK_W-1:0]            i_table_start,
    input logic     [ BLK_W-1:0]            i_table_limit,
    input logic                             i_ptr_valid,
    input logic     [ SYM_W-1:0]            i_ptr_bucket,
    input logic     [ BLK_W-1:0]            i_ptr,
    input logic                             o_wr_cmd_valid,
    input logic                             i_wr_cmd_ready,
    input wr_cmd_t                          o_wr_cmd,
    input logic                             o_wr_data_valid,
    input logic                             i_wr_data_ready,
    input wr_data_t                         o_wr_data
);

  localparam int OFFSET_W = BLK_W + 3;

  // ---------------------------------------------------------------------------
  // Bucket table of the pass
  // ---------------------------------------------------------------------------
  logic [BLK_W-1:0] start_r [BUCKETS];
  logic [BLK_W-1:0] limit_r [BUCKETS];
  logic [      1:0] log_out;

  // The lane takes the record size from i_pass while its table is written
  assign log_out = (i_pass >= 3'd4) ? 2'd3 : (i_pass >= 3'd2) ? 2'd2 : (i_pass == 3'd1) ? 2'd1 : 2'd0;

  always_ff @(posedge i_clk) begin
    if (i_table_valid) begin
      start_r[i_table_bucket] <= i_table_start;
      limit_r[i_table_bucket] <= i_table_limit;
    end
  end

  // Each pointer read for a record lies inside the record's bucket
  a_ptr_in_bucket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ptr_valid |-> (i_ptr >= start_r[i_ptr_bucket]) && (i_ptr < limit_r[i_ptr_bucket]));

  // ---------------------------------------------------------------------------
  // Bytes written in the pass
  // ---------------------------------------------------------------------------

  // Every byte of the output array has an owner flag, set for the slots of the
  // lane's buckets, and a written flag. Both are cleared at each start.
  bit                       owned          [];
  bit                       written        [];
  int unsigned              owned_bytes;
  int unsigned              written_bytes;
  logic                     pass_stopped_r;
  logic        [ADDR_W-1:0] burst_addr_r;
  logic        [       1:0] burst_beat_r;
  logic                     beat_outside;
  logic                     beat_twice;
  logic                     all_written;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_stopped_r <= 1'b0;
      burst_beat_r   <= '0;
      beat_outside   <= 1'b0;
      beat_twice     <= 1'b0;
    end else begin
      beat_outside <= 1'b0;
      beat_twice   <= 1'b0;
      if (i_start) begin
        owned         = new[(OFFSET_W)'(i_quarter_start[LANES]) << 3];
        written       = new[(OFFSET_W)'(i_quarter_start[LANES]) << 3];
        owned_bytes   = 0;
        written_bytes = 0;
        pass_stopped_r <= 1'b0;
      end
      if (i_stop) pass_stopped_r <= 1'b1;

      if (i_table_valid) begin
        for (int slot = int'(i_table_start); slot < int'(i_table_limit); slot++) begin
          for (int byte_index = 0; byte_index < (1 << log_out); byte_index++) begin
            if ((slot << log_out) + byte_index < owned.size()) begin
              owned[(slot<<log_out)+byte_index] = 1'b1;
              owned_bytes++;
            end
          end
        end
      end

      if (o_wr_cmd_valid && i_wr_cmd_ready) begin
        burst_addr_r <= o_wr_cmd.addr - i_out_base;
        burst_beat_r <= '0;
      end else if (o_wr_data_valid && i_wr_data_ready) begin
        burst_beat_r <= burst_beat_r + 2'd1;
      end

      if (o_wr_data_valid && i_wr_data_ready) begin
        for (int byte_index = 0; byte_index < STRB_W; byte_index++) begin
          if (o_wr_data.strb[byte_index]) begin
            longint unsigned offset;
            offset = longint'(burst_addr_r) + longint'(burst_beat_r) * BEAT_BYTES + byte_index;
            if (offset >= owned.size() || !owned[offset]) begin
              beat_outside <= 1'b1;
            end else if (written[offset]) begin
              beat_twice <= 1'b1;
            end else begin
              written[offset] = 1'b1;
              written_bytes++;
            end
          end
        end
      end
    end
  end

  assign all_written = (written_bytes == owned_bytes);

  // No byte outside the lane's buckets is written, and no byte twice
  a_write_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !beat_outside);

  a_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !beat_twice);

  // A pass that ends without a stop has written every byte of its buckets
  a_write_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done && !pass_stopped_r |-> all_written);

endmodule

bind dbs_scatter_lane dbs_scatter_lane_sva u_slot_sva (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_pass         (i_pass),
    .i_out_base     (i_out_base),
    .i_quarter_start(i_quarter_start),
    .i_start        (i_start),
    .i_stop         (i_stop),
    .o_done         (o_done),
    .i_table_valid  (i_table_valid),
    .i_table_bucket (i_table_bucket),
    .i_table_start  (i_table_start),
    .i_table_limit  (i_table_limit),
    .i_ptr_valid    (s2_valid_r),
    .i_ptr_bucket   (s2_digit_r),
    .i_ptr          (s2_entry.ptr),
    .o_wr_cmd_valid (o_wr_cmd_valid),
    .i_wr_cmd_ready (i_wr_cmd_ready),
    .o_wr_cmd       (o_wr_cmd),
    .o_wr_data_valid(o_wr_data_valid),
    .i_wr_data_ready(i_wr_data_ready),
    .o_wr_data      (o_wr_data)
);
