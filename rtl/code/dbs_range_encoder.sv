// =============================================================================
// dbs_range_encoder.sv
// Adaptive binary range encoder with carry propagation
// =============================================================================

module dbs_range_encoder
  import dbs_pkg::*;
#(
    parameter  int unsigned CONTEXTS = 99,
    localparam int unsigned CTX_W    = $clog2(CONTEXTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decisions; i_end asks for the flush and closes the substream
    input  logic             i_valid,
    output logic             o_ready,
    input  logic             i_end,
    input  logic [CTX_W-1:0] i_ctx,
    input  logic             i_bit,
    input  logic             i_reset,

    // Substream bytes, byte 0 in bits 7:0
    output logic        o_valid,
    input  logic        i_ready,
    output logic [ 1:0] o_count,
    output logic [15:0] o_data,
    output logic        o_last
);

  localparam int unsigned PROB_W = 12;
  localparam int unsigned PROB_SHIFT = 5;
  localparam int unsigned RANGE_W = 32;
  localparam int unsigned LOW_W = 33;
  localparam int unsigned EVENT_W = 21;
  localparam int unsigned EVENTS = 4;

  localparam logic [PROB_W-1:0] PROB_INIT = PROB_W'(2048);
  localparam logic [PROB_W:0] PROB_ONE = (PROB_W + 1)'(4096);

  // The loop stages move together while the event FIFO has room. Its ready is
  // an occupancy compare, so no stall path runs through the range loop.
  logic              run;

  // ---------------------------------------------------------------------------
  // Context read stage
  // ---------------------------------------------------------------------------
  logic [       1:0] flush_step_r;
  logic              flush_done;
  logic [PROB_W-1:0] prob_r             [CONTEXTS];
  logic [PROB_W-1:0] prob_read;
  logic [PROB_W-1:0] prob_forward;

  logic              code_valid_r;
  logic              code_flush_r;
  logic              code_final_r;
  logic [       1:0] code_flush_shift_r;
  logic [ CTX_W-1:0] code_ctx_r;
  logic              code_bit_r;
  logic              code_reset_r;
  logic [PROB_W-1:0] code_prob_r;
  logic [PROB_W-1:0] code_prob_next;
  logic              code_fire;

  // An end request becomes three flush items shifting 2, 2 and 1 bytes
  assign flush_done = (flush_step_r == 2'd2);
  assign o_ready    = run && (!i_end || flush_done);

  always_comb begin
    prob_read = PROB_INIT;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (i_ctx == CTX_W'(c)) prob_read = prob_r[c];
    end
  end

  // The coding stage writes its context back at the same edge as this read,
  // so its new value and a pending statistics reset are forwarded.
  always_comb begin
    prob_forward = prob_read;
    if (code_fire && !code_flush_r) begin
      if (code_reset_r) begin
        prob_forward = PROB_INIT;
      end else if (code_ctx_r == i_ctx) begin
        prob_forward = code_prob_next;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_step_r <= '0;
      code_valid_r <= 1'b0;
    end else if (run) begin
      code_valid_r <= i_valid;
      if (i_valid && i_end) flush_step_r <= flush_done ? 2'd0 : flush_step_r + 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (run) begin
      code_flush_r       <= i_end;
      code_final_r       <= i_end && flush_done;
      code_flush_shift_r <= flush_done ? 2'd1 : 2'd2;
      code_ctx_r         <= i_ctx;
      code_bit_r         <= i_bit;
      code_reset_r       <= i_reset;
      code_prob_r        <= prob_forward;
    end
  end

  // ---------------------------------------------------------------------------
  // Context model
  // ---------------------------------------------------------------------------
  assign code_fire = run && code_valid_r;

  always_comb begin
    if (code_bit_r) begin
      code_prob_next = code_prob_r - (code_prob_r >> PROB_SHIFT);
    end else begin
      code_prob_next = code_prob_r + PROB_W'((PROB_ONE - {1'b0, code_prob_r}) >> PROB_SHIFT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        prob_r[c] <= PROB_INIT;
      end
    end else if (code_fire && !code_flush_r) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (code_reset_r) begin
          prob_r[c] <= PROB_INIT;
        end else if (code_ctx_r == CTX_W'(c)) begin
          prob_r[c] <= code_prob_next;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Range loop
  // ---------------------------------------------------------------------------
  logic [       RANGE_W-1:0] range_r;
  logic [RANGE_W-PROB_W-1:0] range_high;
  logic [       RANGE_W-1:0] bound;
  logic [       RANGE_W-1:0] range_rest;
  logic [       RANGE_W-1:0] range_split;
  logic [       RANGE_W-1:0] range_norm;
  logic [               1:0] range_shift;

  // range_rest is written as one multiply-subtract so that synthesis folds the
  // subtraction into the partial-product tree and needs a single carry chain.
  assign range_high  = range_r[RANGE_W-1:PROB_W];
  assign bound       = RANGE_W'(range_high * code_prob_r);
  assign range_rest  = range_r - RANGE_W'(range_high * code_prob_r);
  assign range_split = code_bit_r ? range_rest : bound;

  // The split range is never below 31 << 12, so two byte shifts suffice
  always_comb begin
    if (range_split[31:24] != '0) begin
      range_shift = 2'd0;
      range_norm  = range_split;
    end else if (range_split[23:16] != '0) begin
      range_shift = 2'd1;
      range_norm  = {range_split[23:0], 8'h00};
    end else begin
      range_shift = 2'd2;
      range_norm  = {range_split[15:0], 16'h0000};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      range_r <= '1;
    end else if (code_fire && !code_flush_r) begin
      range_r <= range_norm;
    end
  end

  // ---------------------------------------------------------------------------
  // Low stage
  // ---------------------------------------------------------------------------
  logic               low_valid_r;
  logic [RANGE_W-1:0] low_add_r;
  logic [        1:0] low_shift_r;
  logic               low_final_r;
  logic [  LOW_W-1:0] low_r;
  logic [  LOW_W-1:0] low_sum;
  logic               event_push;
  logic [EVENT_W-1:0] event_in;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_valid_r <= 1'b0;
    end else if (run) begin
      low_valid_r <= code_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (run) begin
      low_add_r   <= (code_bit_r && !code_flush_r) ? bound : '0;
      low_shift_r <= code_flush_r ? code_flush_shift_r : range_shift;
      low_final_r <= code_flush_r && code_final_r;
    end
  end

  assign low_sum = low_r + {1'b0, low_add_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r <= '0;
    end else if (run && low_valid_r) begin
      case (low_shift_r)
        2'd0:    low_r <= low_sum;
        2'd1:    low_r <= {1'b0, low_sum[23:0], 8'h00};
        default: low_r <= {1'b0, low_sum[15:0], 16'h0000};
      endcase
    end
  end

  // One event per shifted byte: its value, its carry and whether it resolves
  // the pending bytes. A second shift never carries.
  assign event_push = run && low_valid_r && (low_shift_r != '0);
  assign event_in = {
    low_final_r,
    low_shift_r == 2'd2,
    low_sum[23:16] != 8'hFF,
    low_sum[23:16],
    low_sum[32] || (low_sum[31:24] != 8'hFF),
    low_sum[32],
    low_sum[31:24]
  };

  // ---------------------------------------------------------------------------
  // Event FIFO
  // ---------------------------------------------------------------------------
  logic               event_valid;
  logic               event_pop;
  logic [EVENT_W-1:0] event_out;
  logic               event_in_ready;

  dbs_fifo #(
      .WIDTH(EVENT_W),
      .DEPTH(EVENTS)
  ) u_event_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (event_push),
      .o_in_ready (event_in_ready),
      .i_in_data  (event_in),
      .o_out_valid(event_valid),
      .i_out_ready(event_pop),
      .o_out_data (event_out),
      // The occupancy count is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign run = event_in_ready;

  // ---------------------------------------------------------------------------
  // Byte emitter
  // ---------------------------------------------------------------------------
  logic [7:0] first_byte;
  logic       first_carry;
  logic       first_resolve;
  logic [7:0] second_byte;
  logic       second_resolve;
  logic       second_present;
  logic       event_final;

  assign first_byte     = event_out[7:0];
  assign first_carry    = event_out[8];
  assign first_resolve  = event_out[9];
  assign second_byte    = event_out[17:10];
  assign second_resolve = event_out[18] && second_present;
  assign second_present = event_out[19];
  assign event_final    = event_out[20];

  logic [      7:0] cache_r;
  logic [LEN_W-1:0] pending_r;

  // The bytes of one event pair are a head byte, a run of equal bytes and a
  // tail byte, each possibly absent
  logic             head_valid_r;
  logic [      7:0] head_r;
  logic [LEN_W-1:0] repeat_r;
  logic [      7:0] repeat_byte_r;
  logic             tail_valid_r;
  logic [      7:0] tail_r;
  logic             final_r;

  logic             drain_fire;
  logic             drain_small;
  logic             drain_empty;
  logic             drain_load;

  logic             head_valid_nxt;
  logic [LEN_W-1:0] repeat_nxt;
  logic             tail_valid_nxt;

  // At most two bytes remain when the run is short enough
  assign drain_small = (repeat_r[LEN_W-1:2] == '0)
                    && ((3'(head_valid_r) + 3'(tail_valid_r) + 3'(repeat_r[1:0])) <= 3'd2);
  assign drain_empty = !head_valid_r && (repeat_r == '0) && !tail_valid_r;
  assign drain_fire = o_valid && i_ready;
  assign drain_load = drain_empty || (drain_fire && drain_small);
  assign event_pop = drain_load && event_valid;

  // Output selection
  always_comb begin
    o_valid        = !drain_empty;
    o_count        = 2'd0;
    o_data         = '0;
    head_valid_nxt = 1'b0;
    repeat_nxt     = repeat_r;
    tail_valid_nxt = tail_valid_r;
    if (head_valid_r) begin
      o_data[7:0] = head_r;
      if (repeat_r != '0) begin
        o_data[15:8] = repeat_byte_r;
        o_count      = 2'd2;
        repeat_nxt   = repeat_r - 1'b1;
      end else if (tail_valid_r) begin
        o_data[15:8]   = tail_r;
        o_count        = 2'd2;
        tail_valid_nxt = 1'b0;
      end else begin
        o_count = 2'd1;
      end
    end else if (repeat_r >= LEN_W'(2)) begin
      o_data     = {repeat_byte_r, repeat_byte_r};
      o_count    = 2'd2;
      repeat_nxt = repeat_r - LEN_W'(2);
    end else if (repeat_r == LEN_W'(1)) begin
      o_data[7:0] = repeat_byte_r;
      repeat_nxt  = '0;
      if (tail_valid_r) begin
        o_data[15:8]   = tail_r;
        o_count        = 2'd2;
        tail_valid_nxt = 1'b0;
      end else begin
        o_count = 2'd1;
      end
    end else if (tail_valid_r) begin
      o_data[7:0]    = tail_r;
      o_count        = 2'd1;
      tail_valid_nxt = 1'b0;
    end
  end

  assign o_last = final_r && drain_small;

  // Cache and pending bytes
  logic             any_resolve;
  logic [      7:0] load_head;
  logic [LEN_W-1:0] load_repeat;
  logic [      7:0] load_repeat_byte;
  logic             load_tail;
  logic [      7:0] cache_nxt;
  logic [LEN_W-1:0] pending_nxt;

  always_comb begin
    any_resolve      = first_resolve || second_resolve;
    load_head        = first_resolve ? cache_r + 8'(first_carry) : cache_r;
    load_repeat_byte = first_carry ? 8'h00 : 8'hFF;
    load_tail        = first_resolve && second_resolve;
    if (first_resolve) begin
      load_repeat = pending_r - 1'b1;
    end else if (second_resolve) begin
      load_repeat = pending_r;
    end else begin
      load_repeat = '0;
    end

    cache_nxt = cache_r;
    if (second_resolve) begin
      cache_nxt = second_byte;
    end else if (first_resolve) begin
      cache_nxt = first_byte;
    end

    if (second_resolve) begin
      pending_nxt = LEN_W'(1);
    end else if (first_resolve) begin
      pending_nxt = second_present ? LEN_W'(2) : LEN_W'(1);
    end else begin
      pending_nxt = pending_r + (second_present ? LEN_W'(2) : LEN_W'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cache_r      <= '0;
      pending_r    <= LEN_W'(1);
      head_valid_r <= 1'b0;
      repeat_r     <= '0;
      tail_valid_r <= 1'b0;
      final_r      <= 1'b0;
    end else begin
      if (event_pop) begin
        cache_r      <= cache_nxt;
        pending_r    <= pending_nxt;
        head_valid_r <= any_resolve;
        repeat_r     <= load_repeat;
        tail_valid_r <= load_tail;
        final_r      <= event_final;
      end else if (drain_load) begin
        head_valid_r <= 1'b0;
        repeat_r     <= '0;
        tail_valid_r <= 1'b0;
        final_r      <= 1'b0;
      end else if (drain_fire) begin
        head_valid_r <= head_valid_nxt;
        repeat_r     <= repeat_nxt;
        tail_valid_r <= tail_valid_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (event_pop) begin
      head_r        <= load_head;
      repeat_byte_r <= load_repeat_byte;
      tail_r        <= first_byte;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready) |=> (o_valid && $stable(
      {o_count, o_data, o_last}
  )));

  a_out_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_count != 2'd0));

  a_range_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) range_r[31:24] != '0);

  a_split_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (code_valid_r && !code_flush_r) |-> (range_split >= RANGE_W'(31 << 12)));

  a_prob_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      code_valid_r |-> ((code_prob_r >= PROB_W'(31)) && (code_prob_r <= PROB_W'(4065))));

  a_ctx_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && !i_end) |-> (i_ctx < CTX_W'(CONTEXTS)));

  a_low_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      low_valid_r |-> (({1'b0, low_r} + (LOW_W + 1)'(low_add_r)) < {1'b1, {LOW_W{1'b0}}}));

  a_pending_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r != '0);
`endif

endmodule
