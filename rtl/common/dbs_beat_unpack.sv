// =============================================================================
// dbs_beat_unpack.sv
// Read beats to a contiguous byte stream
// =============================================================================

module dbs_beat_unpack #(
    parameter  int OUT_BYTES  = 4,
    parameter  int DATA_W     = 256,
    localparam int BEAT_BYTES = DATA_W / 8,
    localparam int COUNT_W    = $clog2(OUT_BYTES + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_beat_valid,
    output logic                   o_beat_ready,
    input  logic [     DATA_W-1:0] i_beat_data,
    input  logic [ BEAT_BYTES-1:0] i_beat_keep,
    input  logic                   i_beat_last,
    output logic                   o_valid,
    input  logic                   i_ready,
    output logic [8*OUT_BYTES-1:0] o_data,
    output logic [    COUNT_W-1:0] o_count,
    output logic                   o_last
);

  localparam int IDX_W = (BEAT_BYTES > 1) ? $clog2(BEAT_BYTES) : 1;
  localparam int REM_W = $clog2(BEAT_BYTES + 1);
  localparam int GROUP_W = 8 * OUT_BYTES + COUNT_W + 1;
  localparam logic [REM_W-1:0] OUT_REM = REM_W'(OUT_BYTES);

  // ---------------------------------------------------------------------------
  // Beat slots
  // ---------------------------------------------------------------------------

  // Slot 0 holds the oldest beat, slot 1 the beat that follows it.
  logic                  slot_valid_r  [2];
  logic [    DATA_W-1:0] slot_data_r   [2];
  logic [     IDX_W-1:0] slot_ptr_r    [2];
  logic [     REM_W-1:0] slot_rem_r    [2];
  logic                  slot_last_r   [2];
  logic                  slot_valid_nxt[2];
  logic [    DATA_W-1:0] slot_data_nxt [2];
  logic [     IDX_W-1:0] slot_ptr_nxt  [2];
  logic [     REM_W-1:0] slot_rem_nxt  [2];
  logic                  slot_last_nxt [2];

  // ---------------------------------------------------------------------------
  // Beat intake
  // ---------------------------------------------------------------------------

  logic [BEAT_BYTES-1:0] keep_first;
  logic [BEAT_BYTES-1:0] keep_final;
  logic [     IDX_W-1:0] in_ptr;
  logic [     IDX_W-1:0] in_end;
  logic [     REM_W-1:0] in_rem;
  logic                  beat_fire;

  assign keep_first = i_beat_keep & ~(i_beat_keep << 1);
  assign keep_final = i_beat_keep & ~(i_beat_keep >> 1);

  always_comb begin
    in_ptr = '0;
    in_end = '0;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      if (keep_first[lane]) in_ptr = in_ptr | IDX_W'(lane);
      if (keep_final[lane]) in_end = in_end | IDX_W'(lane);
    end
  end

  assign in_rem = REM_W'(in_end) - REM_W'(in_ptr) + 1'b1;
  assign beat_fire = i_beat_valid && o_beat_ready;

  // ---------------------------------------------------------------------------
  // Group assembly
  // ---------------------------------------------------------------------------

  logic                   full0;
  logic                   merge;
  logic [      REM_W-1:0] need1;
  logic                   enough1;
  logic                   group_valid;
  logic                   group_ready;
  logic                   fire;
  logic                   drop0;
  logic [8*OUT_BYTES-1:0] group_data;
  logic [    COUNT_W-1:0] group_count;
  logic                   group_last;

  assign full0 = (slot_rem_r[0] >= OUT_REM);
  assign merge = !full0 && !slot_last_r[0];
  assign need1 = OUT_REM - slot_rem_r[0];
  assign enough1 = (slot_rem_r[1] >= need1);
  assign group_valid = slot_valid_r[0] && (!merge || slot_valid_r[1]);
  assign fire = group_valid && group_ready;

  // Slot 1 frees up in the cycle slot 0 is used up, so a beat can enter then.
  // The skid drives group_ready from a register, which keeps i_ready off this
  // path.
  assign drop0 = fire && (slot_rem_r[0] <= OUT_REM);
  assign o_beat_ready = !slot_valid_r[1] || drop0;

  // Bytes past the end of the current beat come from the head of the next.
  always_comb begin
    logic [IDX_W-1:0] lane0;
    logic [IDX_W-1:0] lane1;
    for (int index = 0; index < OUT_BYTES; index++) begin
      lane0 = slot_ptr_r[0] + IDX_W'(index);
      lane1 = slot_ptr_r[1] + IDX_W'(index) - IDX_W'(slot_rem_r[0]);
      if (REM_W'(index) < slot_rem_r[0]) begin
        group_data[8*index+:8] = slot_data_r[0][8*lane0+:8];
      end else begin
        group_data[8*index+:8] = slot_data_r[1][8*lane1+:8];
      end
    end
  end

  always_comb begin
    if (full0) begin
      group_count = COUNT_W'(OUT_BYTES);
      group_last  = slot_last_r[0] && (slot_rem_r[0] == OUT_REM);
    end else if (!merge) begin
      group_count = COUNT_W'(slot_rem_r[0]);
      group_last  = 1'b1;
    end else if (enough1) begin
      group_count = COUNT_W'(OUT_BYTES);
      group_last  = slot_last_r[1] && (slot_rem_r[1] == need1);
    end else begin
      group_count = COUNT_W'(slot_rem_r[0] + slot_rem_r[1]);
      group_last  = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot update
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      slot_valid_nxt[slot] = slot_valid_r[slot];
      slot_data_nxt[slot]  = slot_data_r[slot];
      slot_ptr_nxt[slot]   = slot_ptr_r[slot];
      slot_rem_nxt[slot]   = slot_rem_r[slot];
      slot_last_nxt[slot]  = slot_last_r[slot];
    end

    if (fire && !drop0) begin
      slot_ptr_nxt[0] = slot_ptr_r[0] + IDX_W'(OUT_BYTES);
      slot_rem_nxt[0] = slot_rem_r[0] - OUT_REM;
    end

    if (drop0) begin
      if (merge) begin
        slot_valid_nxt[1] = (slot_rem_r[1] > need1);
        slot_ptr_nxt[1]   = slot_ptr_r[1] + IDX_W'(need1);
        slot_rem_nxt[1]   = slot_rem_r[1] - need1;
      end
      slot_valid_nxt[0] = slot_valid_nxt[1];
      slot_data_nxt[0]  = slot_data_nxt[1];
      slot_ptr_nxt[0]   = slot_ptr_nxt[1];
      slot_rem_nxt[0]   = slot_rem_nxt[1];
      slot_last_nxt[0]  = slot_last_nxt[1];
      slot_valid_nxt[1] = 1'b0;
    end

    if (beat_fire) begin
      if (!slot_valid_nxt[0]) begin
        slot_valid_nxt[0] = 1'b1;
        slot_data_nxt[0]  = i_beat_data;
        slot_ptr_nxt[0]   = in_ptr;
        slot_rem_nxt[0]   = in_rem;
        slot_last_nxt[0]  = i_beat_last;
      end else begin
        slot_valid_nxt[1] = 1'b1;
        slot_data_nxt[1]  = i_beat_data;
        slot_ptr_nxt[1]   = in_ptr;
        slot_rem_nxt[1]   = in_rem;
        slot_last_nxt[1]  = i_beat_last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r[0] <= 1'b0;
      slot_valid_r[1] <= 1'b0;
    end else begin
      slot_valid_r[0] <= slot_valid_nxt[0];
      slot_valid_r[1] <= slot_valid_nxt[1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < 2; slot++) begin
      slot_data_r[slot] <= slot_data_nxt[slot];
      slot_ptr_r[slot]  <= slot_ptr_nxt[slot];
      slot_rem_r[slot]  <= slot_rem_nxt[slot];
      slot_last_r[slot] <= slot_last_nxt[slot];
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------

  dbs_skid #(
      .WIDTH(GROUP_W)
  ) u_out_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (group_valid),
      .o_in_ready (group_ready),
      .i_in_data  ({group_last, group_count, group_data}),
      .o_out_valid(o_valid),
      .i_out_ready(i_ready),
      .o_out_data ({o_last, o_count, o_data})
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic                  first_beat_r;
  logic [BEAT_BYTES-1:0] keep_low;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_beat_r <= 1'b1;
    end else if (beat_fire) begin
      first_beat_r <= i_beat_last;
    end
  end

  assign keep_low = i_beat_keep & (~i_beat_keep + 1'b1);

  initial begin
    if (BEAT_BYTES < 2 || BEAT_BYTES * 8 != DATA_W) $error("dbs_beat_unpack: bad DATA_W");
    if (OUT_BYTES < 1 || OUT_BYTES > BEAT_BYTES) $error("dbs_beat_unpack: bad OUT_BYTES");
  end

  a_keep_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> (i_beat_keep != '0));

  a_keep_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid |-> (((i_beat_keep + keep_low) & i_beat_keep) == '0));

  a_inner_beat_reaches_top :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_beat_valid && !i_beat_last) |-> i_beat_keep[BEAT_BYTES-1]);

  a_later_beat_starts_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_beat_valid && !first_beat_r) |-> i_beat_keep[0]);

  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_beat_valid && !o_beat_ready) |=> (i_beat_valid && $stable(
      i_beat_data
  )));

  a_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_valid_r[1] |-> slot_valid_r[0]);

  a_short_merge_is_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (group_valid && merge && !enough1) |-> slot_last_r[1]);

  a_count_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_count != '0));

  if (OUT_BYTES + 1 < 2 ** COUNT_W) begin : g_count_check
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_valid |-> (o_count <= COUNT_W'(OUT_BYTES)));
  end

  a_full_unless_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !o_last) |-> (o_count == COUNT_W'(OUT_BYTES)));

  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready) |=> (o_valid && $stable(
      o_data
  ) && $stable(
      o_count
  )));
`endif

endmodule
