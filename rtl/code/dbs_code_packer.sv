// =============================================================================
// dbs_code_packer.sv
// Substream bytes into line-bounded write bursts
// =============================================================================

module dbs_code_packer
  import dbs_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [ADDR_W-1:0] i_base,
    input logic [ LEN_W-1:0] i_limit,
    input logic [ JOB_W-1:0] i_job,
    input logic              i_stop,

    // Substream bytes, byte 0 in bits 7:0
    input  logic        i_valid,
    output logic        o_ready,
    input  logic [ 1:0] i_count,
    input  logic [15:0] i_data,
    input  logic        i_last,

    output logic [LEN_W-1:0] o_length,
    output logic             o_overflow,
    output logic             o_done,
    output logic             o_quiet,

    // Write stream
    output logic                    o_wr_cmd_valid,
    input  logic                    i_wr_cmd_ready,
    output wr_cmd_t                 o_wr_cmd,
    output logic                    o_wr_data_valid,
    input  logic                    i_wr_data_ready,
    output wr_data_t                o_wr_data,
    input  logic                    i_wr_resp_valid,
    input  logic     [WR_CNT_W-1:0] i_wr_inflight
);

  localparam int unsigned BEATS = 8;
  localparam int unsigned LINES = 4;
  localparam int unsigned BURSTS = 4;
  localparam int unsigned BEAT_W = DATA_W + STRB_W;
  localparam int unsigned LINE_W = ADDR_W + 2;
  localparam logic [BEAT_SHIFT-1:0] LAST_LANE = '1;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic [    ADDR_W-1:0] pos_r;
  logic [     LEN_W-1:0] room_r;
  logic [     LEN_W-1:0] length_r;
  logic [    DATA_W-1:0] beat_data_r;
  logic [    STRB_W-1:0] beat_strb_r;
  logic [           1:0] line_beats_r;
  logic [    ADDR_W-1:0] line_addr_r;
  logic                  flush_r;
  logic                  closed_r;
  logic                  overflow_r;

  logic                  beat_in_ready;
  logic                  line_in_ready;
  logic                  beat_push;
  logic [    BEAT_W-1:0] beat_in;
  logic                  line_push;
  logic [    LINE_W-1:0] line_in;

  // ---------------------------------------------------------------------------
  // Byte intake
  // ---------------------------------------------------------------------------
  logic                  take;
  logic                  short_room;
  logic [           1:0] taken;
  logic [BEAT_SHIFT-1:0] lane;
  logic [    DATA_W-1:0] beat_data_nxt;
  logic [    STRB_W-1:0] beat_strb_nxt;
  logic                  beat_full;
  logic                  spill;
  logic [    ADDR_W-1:0] beat_addr;
  logic                  line_end;
  logic                  flush_now;
  logic                  flush_beat;

  // A beat and a line command may both be pushed in one cycle
  assign o_ready    = !i_stop && !flush_r && !closed_r && !overflow_r && beat_in_ready
                   && line_in_ready;
  assign take = i_valid && o_ready;
  assign short_room = (room_r[LEN_W-1:2] == '0) && (room_r[1:0] < i_count);
  assign taken = short_room ? room_r[1:0] : i_count;
  assign lane = pos_r[BEAT_SHIFT-1:0];
  assign beat_addr = {pos_r[ADDR_W-1:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}};
  assign line_end = (pos_r[LINE_SHIFT-1:BEAT_SHIFT] == '1);

  always_comb begin
    beat_data_nxt = beat_data_r;
    beat_strb_nxt = beat_strb_r;
    if (taken != 2'd0) begin
      beat_data_nxt[8*lane+:8] = i_data[7:0];
      beat_strb_nxt[lane]      = 1'b1;
    end
    if ((taken == 2'd2) && (lane != LAST_LANE)) begin
      beat_data_nxt[8*(lane+1'b1)+:8] = i_data[15:8];
      beat_strb_nxt[lane+1'b1]        = 1'b1;
    end
  end

  assign beat_full = (taken != 2'd0)
                  && ((lane == LAST_LANE) || ((taken == 2'd2) && (lane == LAST_LANE - 1'b1)));
  assign spill = (taken == 2'd2) && (lane == LAST_LANE);

  // The final partial beat and line go out the cycle after the last byte
  assign flush_now = flush_r && !closed_r && !i_stop && beat_in_ready && line_in_ready;
  assign flush_beat = flush_now && (beat_strb_r != '0);

  // ---------------------------------------------------------------------------
  // Beat and line assembly
  // ---------------------------------------------------------------------------
  always_comb begin
    beat_push = 1'b0;
    beat_in   = {beat_strb_nxt, beat_data_nxt};
    line_push = 1'b0;
    line_in   = {line_beats_r == '0 ? beat_addr : line_addr_r, line_beats_r};
    if (take && beat_full) begin
      beat_push = 1'b1;
      line_push = line_end;
    end else if (flush_beat) begin
      beat_push = 1'b1;
      beat_in   = {beat_strb_r, beat_data_r};
      line_push = 1'b1;
    end else if (flush_now && (line_beats_r != '0)) begin
      line_push = 1'b1;
      line_in   = {line_addr_r, line_beats_r - 1'b1};
    end
  end

  // The reset marks the start of a command, so the position and the room are
  // loaded from the command there
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r        <= i_base;
      room_r       <= i_limit;
      length_r     <= '0;
      beat_strb_r  <= '0;
      line_beats_r <= '0;
      flush_r      <= 1'b0;
      closed_r     <= 1'b0;
      overflow_r   <= 1'b0;
    end else begin
      if (take) begin
        pos_r    <= pos_r + ADDR_W'(taken);
        room_r   <= room_r - LEN_W'(taken);
        length_r <= length_r + LEN_W'(taken);
        if (short_room) begin
          overflow_r <= 1'b1;
        end else if (i_last) begin
          flush_r <= 1'b1;
        end
        if (beat_full) begin
          beat_strb_r  <= spill ? STRB_W'(1) : '0;
          line_beats_r <= line_end ? '0 : line_beats_r + 1'b1;
        end else begin
          beat_strb_r <= beat_strb_nxt;
        end
      end
      if (flush_now) closed_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      beat_data_r <= beat_full ? {{(DATA_W - 8) {1'b0}}, i_data[15:8]} : beat_data_nxt;
      if (beat_full && (line_beats_r == '0)) line_addr_r <= beat_addr;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat, line and burst queues
  // ---------------------------------------------------------------------------
  logic              beat_valid;
  logic              beat_pop;
  logic [BEAT_W-1:0] beat_out;
  logic              line_valid;
  logic              line_pop;
  logic [LINE_W-1:0] line_out;
  logic              burst_in_ready;
  logic              burst_valid;
  logic              burst_pop;
  logic [       1:0] burst_beats_m1;

  dbs_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(BEATS)
  ) u_beat_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (beat_push),
      .o_in_ready (beat_in_ready),
      .i_in_data  (beat_in),
      .o_out_valid(beat_valid),
      .i_out_ready(beat_pop),
      .o_out_data (beat_out),
      // The occupancy count is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  dbs_fifo #(
      .WIDTH(LINE_W),
      .DEPTH(LINES)
  ) u_line_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (line_push),
      .o_in_ready (line_in_ready),
      .i_in_data  (line_in),
      .o_out_valid(line_valid),
      .i_out_ready(line_pop),
      .o_out_data (line_out),
      // The occupancy count is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Beat counts of the bursts issued and not yet sent
  dbs_fifo #(
      .WIDTH(2),
      .DEPTH(BURSTS)
  ) u_burst_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (line_pop),
      .o_in_ready (burst_in_ready),
      .i_in_data  (line_out[1:0]),
      .o_out_valid(burst_valid),
      .i_out_ready(burst_pop),
      .o_out_data (burst_beats_m1),
      // The occupancy count is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Write stream
  // ---------------------------------------------------------------------------
  logic                cmd_held_r;
  logic [         1:0] burst_beat_r;
  logic [WR_CNT_W-1:0] outstanding_r;
  logic                burst_last;

  // A command already offered stays offered through a stop
  assign o_wr_cmd_valid = line_valid && burst_in_ready && (outstanding_r != '1)
                       && (!i_stop || cmd_held_r);
  assign o_wr_cmd = '{addr: line_out[LINE_W-1:2], beats_m1: line_out[1:0], job: i_job};
  assign line_pop = o_wr_cmd_valid && i_wr_cmd_ready;

  assign burst_last = (burst_beat_r == burst_beats_m1);
  assign o_wr_data_valid = beat_valid && burst_valid;
  assign o_wr_data = '{
          data: beat_out[DATA_W-1:0],
          strb: beat_out[BEAT_W-1:DATA_W],
          last: burst_last
      };
  assign beat_pop = o_wr_data_valid && i_wr_data_ready;
  assign burst_pop = beat_pop && burst_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_held_r    <= 1'b0;
      burst_beat_r  <= '0;
      outstanding_r <= '0;
    end else begin
      cmd_held_r <= o_wr_cmd_valid && !i_wr_cmd_ready;
      if (beat_pop) burst_beat_r <= burst_last ? '0 : burst_beat_r + 1'b1;
      outstanding_r <= outstanding_r + WR_CNT_W'(line_pop) - WR_CNT_W'(i_wr_resp_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign o_length   = length_r;
  assign o_overflow = overflow_r;
  assign o_quiet    = (outstanding_r == '0) && (i_wr_inflight == '0) && !burst_valid && !cmd_held_r;
  assign o_done     = closed_r && !line_valid && o_quiet;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_wr_cmd_valid && !i_wr_cmd_ready) |=> (o_wr_cmd_valid && $stable(
      o_wr_cmd
  )));

  a_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_wr_data_valid && !i_wr_data_ready) |=> (o_wr_data_valid && $stable(
      o_wr_data
  )));

  a_cmd_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_cmd_valid |->
      ((32'(o_wr_cmd.addr[LINE_SHIFT-1:BEAT_SHIFT]) + 32'(o_wr_cmd.beats_m1)) < LINE_BEATS)
      && (o_wr_cmd.addr[BEAT_SHIFT-1:0] == '0));

  a_within_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) length_r <= i_limit);

  a_no_response_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_resp_valid |-> (outstanding_r != '0));

  a_beat_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_push |-> beat_in_ready);

  a_line_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_push |-> line_in_ready);

  a_strobes_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_push |-> (beat_in[BEAT_W-1:DATA_W] != '0));
`endif

endmodule
