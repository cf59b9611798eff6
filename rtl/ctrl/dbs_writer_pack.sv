// =============================================================================
// dbs_writer_pack.sv
// Byte realignment and line burst forming for the stream writer
// =============================================================================

module dbs_writer_pack
  import dbs_pkg::*;
#(
    parameter int unsigned DATA_DEPTH = 8,
    parameter int unsigned CMD_DEPTH  = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Byte chunks, already placed by the address stage
    input  logic                         i_tok_valid,
    output logic                         o_tok_ready,
    input  logic                         i_tok_flush,
    input  logic                         i_tok_final,
    input  logic                         i_tok_emit,
    input  logic [       BEAT_SHIFT-1:0] i_tok_rot,
    input  logic [           STRB_W-1:0] i_tok_mask_cur,
    input  logic [           STRB_W-1:0] i_tok_mask_next,
    input  logic [ADDR_W-BEAT_SHIFT-1:0] i_tok_beat,
    input  logic [           DATA_W-1:0] i_tok_data,

    input  logic [JOB_W-1:0] i_job,
    input  logic             i_discard,
    output logic             o_drained,

    // Write stream
    output logic     o_wr_cmd_valid,
    input  logic     i_wr_cmd_ready,
    output wr_cmd_t  o_wr_cmd,
    output logic     o_wr_data_valid,
    input  logic     i_wr_data_ready,
    output wr_data_t o_wr_data,
    input  logic     i_wr_resp_valid
);

  localparam int unsigned BEAT_W = ADDR_W - BEAT_SHIFT;
  localparam int unsigned DATA_ENTRY_W = DATA_W + STRB_W + 1;
  localparam int unsigned CMD_ENTRY_W = BEAT_W + 2;
  localparam int unsigned DATA_COUNT_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned CMD_COUNT_W = $clog2(CMD_DEPTH + 1);
  localparam int unsigned RELEASE_W = DATA_COUNT_W + 1;

  // Rotates toward higher byte lanes, so byte p of the result is byte p - rot
  function automatic logic [DATA_W-1:0] rotate_bytes(input logic [DATA_W-1:0] data,
                                                     input logic [BEAT_SHIFT-1:0] rot);
    logic [DATA_W-1:0] value;
    value = data;
    for (int level = 0; level < BEAT_SHIFT; level++) begin
      if (rot[level]) begin
        value = (value << (8 << level)) | (value >> (DATA_W - (8 << level)));
      end
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Merge stage
  // ---------------------------------------------------------------------------
  logic                  b_valid_r;
  logic                  b_flush_r;
  logic                  b_final_r;
  logic                  b_emit_r;
  logic [BEAT_SHIFT-1:0] b_rot_r;
  logic [    STRB_W-1:0] b_mask_cur_r;
  logic [    STRB_W-1:0] b_mask_next_r;
  logic [    BEAT_W-1:0] b_beat_r;
  logic [    DATA_W-1:0] b_data_r;

  logic [    DATA_W-1:0] pend_data_r;
  logic [    STRB_W-1:0] pend_strb_r;
  logic                  open_r;
  logic [    BEAT_W-1:0] open_beat_r;
  logic [           1:0] open_count_r;

  logic                  data_in_ready;
  logic                  cmd_in_ready;
  logic                  b_fire;
  logic [    DATA_W-1:0] rotated;
  logic [    DATA_W-1:0] merged;
  logic [    STRB_W-1:0] merged_strb;
  logic                  push_beat;
  logic [    DATA_W-1:0] push_data;
  logic [    STRB_W-1:0] push_strb;
  logic                  push_close;
  logic                  push_cmd;
  logic [    BEAT_W-1:0] push_cmd_beat;
  logic [           1:0] push_cmd_count;

  assign b_fire      = b_valid_r && !i_discard && data_in_ready && cmd_in_ready;
  assign o_tok_ready = !i_discard && (!b_valid_r || b_fire);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (i_discard) begin
      b_valid_r <= 1'b0;
    end else if (o_tok_ready) begin
      b_valid_r <= i_tok_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_tok_ready && i_tok_valid) begin
      b_flush_r     <= i_tok_flush;
      b_final_r     <= i_tok_final;
      b_emit_r      <= i_tok_emit;
      b_rot_r       <= i_tok_rot;
      b_mask_cur_r  <= i_tok_mask_cur;
      b_mask_next_r <= i_tok_mask_next;
      b_beat_r      <= i_tok_beat;
      b_data_r      <= i_tok_data;
    end
  end

  assign rotated     = rotate_bytes(b_data_r, b_rot_r);
  assign merged_strb = pend_strb_r | b_mask_cur_r;

  always_comb begin
    for (int i = 0; i < STRB_W; i++) begin
      merged[8*i+:8] = b_mask_cur_r[i] ? rotated[8*i+:8] : pend_data_r[8*i+:8];
    end
  end

  // A flush writes out the partial beat and always ends the burst
  always_comb begin
    if (b_flush_r) begin
      push_beat  = b_fire && (pend_strb_r != '0);
      push_data  = pend_data_r;
      push_strb  = pend_strb_r;
      push_close = 1'b1;
    end else begin
      push_beat  = b_fire && b_emit_r;
      push_data  = merged;
      push_strb  = merged_strb;
      push_close = (b_beat_r[1:0] == 2'b11) || (b_final_r && b_mask_next_r == '0);
    end
    push_cmd       = push_beat && push_close;
    push_cmd_beat  = open_r ? open_beat_r : b_beat_r;
    push_cmd_count = open_r ? open_count_r + 1'b1 : 2'd0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_strb_r <= '0;
      open_r      <= 1'b0;
    end else if (i_discard) begin
      pend_strb_r <= '0;
      open_r      <= 1'b0;
    end else if (b_fire) begin
      if (b_flush_r) begin
        pend_strb_r <= '0;
      end else if (b_emit_r) begin
        pend_strb_r <= b_mask_next_r;
      end else begin
        pend_strb_r <= merged_strb;
      end

      if (push_beat) begin
        open_r <= !push_close;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_fire && !b_flush_r) begin
      pend_data_r <= b_emit_r ? rotated : merged;
    end
    if (push_beat && !push_close) begin
      open_beat_r  <= push_cmd_beat;
      open_count_r <= push_cmd_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat and command queues
  // ---------------------------------------------------------------------------
  logic                    data_out_valid;
  logic                    data_pop;
  logic [DATA_ENTRY_W-1:0] data_out;
  logic                    cmd_out_valid;
  logic                    cmd_pop;
  logic [ CMD_ENTRY_W-1:0] cmd_out;
  logic [DATA_COUNT_W-1:0] data_count;
  logic [ CMD_COUNT_W-1:0] cmd_count;

  dbs_fifo #(
      .WIDTH(DATA_ENTRY_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (push_beat),
      .o_in_ready (data_in_ready),
      .i_in_data  ({push_close, push_strb, push_data}),
      .o_out_valid(data_out_valid),
      .i_out_ready(data_pop),
      .o_out_data (data_out),
      .o_count    (data_count)
  );

  dbs_fifo #(
      .WIDTH(CMD_ENTRY_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (push_cmd),
      .o_in_ready (cmd_in_ready),
      .i_in_data  ({push_cmd_count, push_cmd_beat}),
      .o_out_valid(cmd_out_valid),
      .i_out_ready(cmd_pop),
      .o_out_data (cmd_out),
      .o_count    (cmd_count)
  );

  // ---------------------------------------------------------------------------
  // Write stream
  // ---------------------------------------------------------------------------
  logic                 cmd_hold_r;
  logic [RELEASE_W-1:0] released_r;
  logic [ WR_CNT_W-1:0] outstanding_r;
  logic                 cmd_take;
  logic                 data_take;
  logic                 junk_pop;

  // On a discard only a command already shown to the master is completed,
  // because a valid may not be withdrawn. Queued commands and their beats are
  // dropped.
  assign o_wr_cmd_valid    = cmd_out_valid && (!i_discard || cmd_hold_r);
  assign o_wr_cmd.addr     = {cmd_out[BEAT_W-1:0], BEAT_SHIFT'(0)};
  assign o_wr_cmd.beats_m1 = cmd_out[CMD_ENTRY_W-1-:2];
  assign o_wr_cmd.job      = i_job;
  assign cmd_take          = o_wr_cmd_valid && i_wr_cmd_ready;
  assign cmd_pop           = cmd_take || (i_discard && cmd_out_valid && !cmd_hold_r);

  assign o_wr_data_valid   = data_out_valid && (released_r != '0);
  assign o_wr_data.data    = data_out[DATA_W-1:0];
  assign o_wr_data.strb    = data_out[DATA_W+:STRB_W];
  assign o_wr_data.last    = data_out[DATA_ENTRY_W-1];
  assign data_take         = o_wr_data_valid && i_wr_data_ready;
  assign junk_pop          = i_discard && data_out_valid && (released_r == '0) && !o_wr_cmd_valid;
  assign data_pop          = data_take || junk_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_hold_r    <= 1'b0;
      released_r    <= '0;
      outstanding_r <= '0;
    end else begin
      cmd_hold_r <= o_wr_cmd_valid && !i_wr_cmd_ready;
      released_r    <= released_r + (cmd_take ? RELEASE_W'(o_wr_cmd.beats_m1) + 1'b1 : '0) -
                       RELEASE_W'(data_take);
      outstanding_r <= outstanding_r + WR_CNT_W'(cmd_take) - WR_CNT_W'(i_wr_resp_valid);
    end
  end

  assign o_drained = !b_valid_r && (pend_strb_r == '0) && !open_r && !cmd_out_valid &&
                     !data_out_valid && (released_r == '0) && (outstanding_r == '0);

  logic unused_counts;
  assign unused_counts = ^{data_count, cmd_count};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Beats of every accepted command, oldest first, for the last-beat check
  logic [2:0] burst_beats_q[$];
  logic [2:0] beats_left_r;
  logic [2:0] beats_now;

  always_comb begin
    beats_now = beats_left_r;
    if (beats_left_r == '0) begin
      beats_now = (burst_beats_q.size() != 0) ? burst_beats_q[0] : 3'd0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_beats_q.delete();
      beats_left_r <= '0;
    end else begin
      if (cmd_take) begin
        burst_beats_q.push_back(3'(o_wr_cmd.beats_m1) + 3'd1);
      end
      if (data_take) begin
        beats_left_r <= beats_now - 3'd1;
        if (beats_now == 3'd1) begin
          void'(burst_beats_q.pop_front());
        end
      end
    end
  end

  a_last_matches_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_take |-> beats_now != 3'd0 && o_wr_data.last == (beats_now == 3'd1));

  a_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_cmd_valid && !i_wr_cmd_ready |=> o_wr_cmd_valid && $stable(
      o_wr_cmd
  ));

  a_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_data_valid && !i_wr_data_ready |=> o_wr_data_valid && $stable(
      o_wr_data
  ));

  a_burst_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push_beat && open_r |-> b_beat_r == open_beat_r + BEAT_W'(open_count_r) + 1'b1);

  a_burst_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push_cmd |-> 3'(push_cmd_beat[1:0]) + 3'(push_cmd_count) <= 3'd3);

  a_flush_leaves_nothing_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_fire && b_flush_r && pend_strb_r == '0 |-> !open_r);

  a_beat_has_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_beat |-> push_strb != '0);

  a_no_overlap_with_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_fire && !b_flush_r |-> (pend_strb_r & b_mask_cur_r) == '0);

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_resp_valid |-> outstanding_r != '0);

  a_released_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) released_r <= RELEASE_W'(DATA_DEPTH));
`endif

endmodule
