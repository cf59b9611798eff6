// =============================================================================
// dbs_range_coder.sv
// Token binarizer, statistics reset rule and range encoder
// =============================================================================

module dbs_range_coder
  import dbs_pkg::*;
#(
    parameter int unsigned RUN_W = 23
) (
    input logic i_clk,
    input logic i_rst_n,

    // Token entries from the move-to-front stage
    input  logic             i_tok_valid,
    output logic             o_tok_ready,
    input  logic             i_tok_run,
    input  logic [RUN_W-1:0] i_tok_run_len,
    input  logic [SYM_W-1:0] i_tok_rank,
    input  logic             i_tok_last,

    // Substream bytes
    output logic        o_valid,
    input  logic        i_ready,
    output logic [ 1:0] o_count,
    output logic [15:0] o_data,
    output logic        o_last
);

  localparam int unsigned CONTEXTS = 99;
  localparam int unsigned CTX_W = $clog2(CONTEXTS);
  localparam int unsigned EXP_W = $clog2(RUN_W);
  localparam int unsigned COST_W = 4;

  // Context numbers
  localparam logic [CTX_W-1:0] CTX_RANK_EXP = CTX_W'(4);
  localparam logic [CTX_W-1:0] CTX_RANK_MANT = CTX_W'(25);
  localparam logic [CTX_W-1:0] CTX_RUN_EXP = CTX_W'(53);
  localparam logic [CTX_W-1:0] CTX_RUN_HEAD = CTX_W'(76);
  localparam logic [CTX_W-1:0] CTX_RUN_TAIL = CTX_W'(98);
  localparam logic [EXP_W-1:0] RANK_EXP_LAST = EXP_W'(6);

  // Statistics reset rule, in units of 1/65536 of a cost class
  localparam int unsigned STAT_W = 22;
  localparam int unsigned COUNT_W = 11;
  localparam int unsigned FAST_SHIFT = 5;
  localparam int unsigned SLOW_SHIFT = 10;
  localparam int unsigned WINDOW = 1024;

  localparam logic signed [STAT_W-1:0] STAT_START = STAT_W'(131072);
  localparam logic signed [STAT_W-1:0] STAT_MAX = STAT_W'(524288);
  localparam logic signed [STAT_W-1:0] GAP_HIGH = STAT_W'(163840);
  localparam logic signed [STAT_W-1:0] GAP_LOW = -STAT_W'(163840);

  // ---------------------------------------------------------------------------
  // Entry split
  // ---------------------------------------------------------------------------
  logic              split_rank_r;
  logic              split_is_run;
  logic              split_rank_left;
  logic              split_take;

  logic              tok_valid_r;
  logic              tok_run_r;
  logic [ RUN_W-1:0] tok_value_r;
  logic [ EXP_W-1:0] tok_exp_r;
  logic [COST_W-1:0] tok_cost_r;
  logic              tok_last_r;
  logic              tok_advance;

  logic [ RUN_W-1:0] split_value;
  logic [ EXP_W-1:0] split_exp;

  // An entry carries a run, then a rank, so the run goes first
  assign split_is_run    = i_tok_run && !split_rank_r;
  assign split_rank_left = split_is_run && (i_tok_rank != '0);
  assign split_take      = i_tok_valid && tok_advance;
  assign o_tok_ready     = tok_advance && !split_rank_left;
  assign split_value     = split_is_run ? i_tok_run_len : RUN_W'(i_tok_rank);

  always_comb begin
    split_exp = '0;
    for (int i = 1; i < RUN_W; i++) begin
      if (split_value[i]) split_exp = EXP_W'(i);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_rank_r <= 1'b0;
      tok_valid_r  <= 1'b0;
    end else if (tok_advance) begin
      tok_valid_r <= i_tok_valid;
      if (split_take) split_rank_r <= split_rank_left;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tok_advance) begin
      tok_run_r   <= split_is_run;
      tok_value_r <= split_value;
      tok_exp_r   <= split_exp;
      tok_cost_r  <= split_is_run ? '0 : COST_W'(split_exp) + 1'b1;
      tok_last_r  <= i_tok_last && !split_rank_left;
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics reset rule
  // ---------------------------------------------------------------------------
  logic                      stat_valid_r;
  logic                      stat_run_r;
  logic        [  RUN_W-1:0] stat_value_r;
  logic        [  EXP_W-1:0] stat_exp_r;
  logic                      stat_last_r;
  // Fast average S, slow average L and token count N
  logic signed [ STAT_W-1:0] fast_r;
  logic signed [ STAT_W-1:0] slow_r;
  logic        [COUNT_W-1:0] count_r;
  logic                      stat_advance;
  logic                      token_load;

  logic signed [ STAT_W-1:0] target;
  logic signed [ STAT_W-1:0] fast_step;
  logic signed [ STAT_W-1:0] slow_keep;
  logic signed [ STAT_W-1:0] slow_from_fast;
  logic signed [ STAT_W-1:0] gap;
  logic                      fire;

  // The slow average of a token depends on whether the token before it fired.
  // Both outcomes are formed while that reset is decided, to keep the compare
  // out of the add chain. fire belongs to the token held in this stage, and
  // the held averages do not yet include its reset.
  assign target = signed'({{(STAT_W - COST_W - 16) {1'b0}}, tok_cost_r, 16'h0000});
  assign fast_step = fast_r + ((target - fast_r) >>> FAST_SHIFT);
  assign slow_keep = slow_r + ((target - slow_r) >>> SLOW_SHIFT);
  assign slow_from_fast = fast_r + ((target - fast_r) >>> SLOW_SHIFT);
  assign gap = fast_r - slow_r;
  assign fire           = stat_valid_r && (count_r == COUNT_W'(WINDOW))
                       && ((gap >= GAP_HIGH) || (gap <= GAP_LOW));

  assign stat_advance = !stat_valid_r || token_load;
  assign tok_advance = !tok_valid_r || stat_advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_valid_r <= 1'b0;
      fast_r       <= STAT_START;
      slow_r       <= STAT_START;
      count_r      <= '0;
    end else if (stat_advance) begin
      stat_valid_r <= tok_valid_r;
      if (tok_valid_r) begin
        fast_r <= fast_step;
        slow_r <= fire ? slow_from_fast : slow_keep;
        if (fire) begin
          count_r <= COUNT_W'(1);
        end else if (count_r != COUNT_W'(WINDOW)) begin
          count_r <= count_r + 1'b1;
        end
      end else if (fire) begin
        slow_r  <= fast_r;
        count_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stat_advance) begin
      stat_run_r   <= tok_run_r;
      stat_value_r <= tok_value_r;
      stat_exp_r   <= tok_exp_r;
      stat_last_r  <= tok_last_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Binarizer
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PHASE_FLAG = 2'd0,
    PHASE_EXP  = 2'd1,
    PHASE_MANT = 2'd2
  } phase_e;

  logic               cur_valid_r;
  logic               cur_run_r;
  logic   [RUN_W-1:0] cur_value_r;
  logic   [EXP_W-1:0] cur_exp_r;
  logic               cur_reset_r;
  logic               cur_last_r;
  phase_e             phase_r;
  logic   [EXP_W-1:0] index_r;

  logic               after_run_r;
  logic   [      1:0] flag_class_r;
  logic   [      1:0] rank_class_r;
  logic               end_pending_r;
  logic               closed_r;

  logic               dec_valid_r;
  logic               dec_end_r;
  logic   [CTX_W-1:0] dec_ctx_r;
  logic               dec_bit_r;
  logic               dec_reset_r;
  logic               dec_advance;
  logic               enc_ready;

  logic               bit_now;
  logic   [CTX_W-1:0] ctx_now;
  logic               exp_stop;
  logic               token_done;
  logic               emit;
  phase_e             phase_nxt;
  logic   [EXP_W-1:0] index_nxt;
  logic               after_run_nxt;
  logic   [CTX_W-1:0] mant_base;

  assign dec_advance = !dec_valid_r || enc_ready;
  assign emit        = dec_advance && cur_valid_r;

  // Rank mantissa contexts start at 25 + e(e-1)/2
  always_comb begin
    case (cur_exp_r)
      EXP_W'(1): mant_base = CTX_RANK_MANT;
      EXP_W'(2): mant_base = CTX_RANK_MANT + CTX_W'(1);
      EXP_W'(3): mant_base = CTX_RANK_MANT + CTX_W'(3);
      EXP_W'(4): mant_base = CTX_RANK_MANT + CTX_W'(6);
      EXP_W'(5): mant_base = CTX_RANK_MANT + CTX_W'(10);
      EXP_W'(6): mant_base = CTX_RANK_MANT + CTX_W'(15);
      default:   mant_base = CTX_RANK_MANT + CTX_W'(21);
    endcase
  end

  // Decision of the current step
  always_comb begin
    bit_now    = 1'b0;
    ctx_now    = '0;
    exp_stop   = 1'b0;
    token_done = 1'b0;
    phase_nxt  = phase_r;
    index_nxt  = index_r;
    case (phase_r)
      PHASE_FLAG: begin
        bit_now   = cur_run_r;
        ctx_now   = CTX_W'(flag_class_r);
        phase_nxt = PHASE_EXP;
        index_nxt = '0;
      end
      PHASE_EXP: begin
        bit_now  = (index_r < cur_exp_r);
        exp_stop = !bit_now || (!cur_run_r && (index_r == RANK_EXP_LAST));
        if (cur_run_r) begin
          ctx_now = CTX_RUN_EXP + CTX_W'(index_r);
        end else begin
          ctx_now = CTX_RANK_EXP + CTX_W'(index_r) + CTX_W'({index_r, 1'b0}) + CTX_W'(rank_class_r);
        end
        if (exp_stop) begin
          token_done = (cur_exp_r == '0);
          phase_nxt  = PHASE_MANT;
          index_nxt  = cur_exp_r - 1'b1;
        end else begin
          index_nxt = index_r + 1'b1;
        end
      end
      default: begin
        bit_now    = cur_value_r[index_r];
        token_done = (index_r == '0);
        index_nxt  = index_r - 1'b1;
        if (!cur_run_r) begin
          ctx_now = mant_base + CTX_W'(index_r);
        end else if (index_r == cur_exp_r - 1'b1) begin
          ctx_now = CTX_RUN_HEAD + CTX_W'(cur_exp_r) - 1'b1;
        end else begin
          ctx_now = CTX_RUN_TAIL;
        end
      end
    endcase
  end

  // A token after the quarter's last one is never loaded
  assign token_load    = dec_advance && !closed_r
                      && (!cur_valid_r || (token_done && !cur_last_r));
  assign after_run_nxt = (emit && token_done) ? cur_run_r : after_run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r   <= 1'b0;
      after_run_r   <= 1'b0;
      flag_class_r  <= '0;
      rank_class_r  <= '0;
      end_pending_r <= 1'b0;
      closed_r      <= 1'b0;
      dec_valid_r   <= 1'b0;
    end else if (dec_advance) begin
      dec_valid_r <= cur_valid_r || end_pending_r;
      if (end_pending_r) end_pending_r <= 1'b0;

      if (emit && token_done) begin
        after_run_r <= cur_run_r;
        if (cur_run_r) begin
          rank_class_r <= 2'd0;
        end else if (cur_value_r == RUN_W'(1)) begin
          flag_class_r <= 2'd1;
          rank_class_r <= 2'd1;
        end else begin
          flag_class_r <= (cur_value_r <= RUN_W'(3)) ? 2'd2 : 2'd3;
          rank_class_r <= 2'd2;
        end
        if (cur_last_r) begin
          end_pending_r <= 1'b1;
          closed_r      <= 1'b1;
        end
      end

      if (token_load) begin
        cur_valid_r <= stat_valid_r;
      end else if (emit && token_done) begin
        cur_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_advance) begin
      dec_end_r   <= !cur_valid_r;
      dec_ctx_r   <= ctx_now;
      dec_bit_r   <= bit_now;
      dec_reset_r <= cur_reset_r && token_done;
      if (token_load) begin
        cur_run_r   <= stat_run_r;
        cur_value_r <= stat_value_r;
        cur_exp_r   <= stat_exp_r;
        cur_reset_r <= fire;
        cur_last_r  <= stat_last_r;
        phase_r     <= after_run_nxt ? PHASE_EXP : PHASE_FLAG;
        index_r     <= '0;
      end else if (emit) begin
        phase_r <= phase_nxt;
        index_r <= index_nxt;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Range encoder
  // ---------------------------------------------------------------------------
  dbs_range_encoder #(
      .CONTEXTS(CONTEXTS)
  ) u_encoder (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(dec_valid_r),
      .o_ready(enc_ready),
      .i_end  (dec_end_r),
      .i_ctx  (dec_ctx_r),
      .i_bit  (dec_bit_r),
      .i_reset(dec_reset_r),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_count(o_count),
      .o_data (o_data),
      .o_last (o_last)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_token_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_tok_valid && !o_tok_ready) |=>
      (i_tok_valid && $stable(
      {i_tok_run, i_tok_run_len, i_tok_rank, i_tok_last}
  )));

  a_value_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cur_valid_r |-> (cur_value_r != '0));

  a_rank_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cur_valid_r && !cur_run_r) |-> (cur_value_r <= RUN_W'(255)));

  a_no_run_after_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (token_load && stat_valid_r && stat_run_r) |-> !after_run_nxt);

  a_averages_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fast_r >= 0) && (fast_r <= STAT_MAX) && (slow_r >= 0) && (slow_r <= STAT_MAX));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(WINDOW));

  a_decision_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (dec_valid_r && !enc_ready) |=>
      (dec_valid_r && $stable(
      {dec_end_r, dec_ctx_r, dec_bit_r, dec_reset_r}
  )));
`endif

endmodule
