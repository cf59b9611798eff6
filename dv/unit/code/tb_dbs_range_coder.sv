// =============================================================================
// tb_dbs_range_coder.sv
// Range encoder and coder against the reference model
// =============================================================================

module tb_dbs_range_coder;
  import dbs_pkg::*;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  import "DPI-C" function void tbc_rc_clear();
  import "DPI-C" function void tbc_rc_push(
    input int bit_value,
    input int prob
  );
  import "DPI-C" function int tbc_rc_encode();
  import "DPI-C" function int tbc_rc_byte(input int index);
  import "DPI-C" function int tbc_rc_carries();
  import "DPI-C" function int tbc_rc_longest_carry();
  import "DPI-C" function int tbc_prob_update(
    input int prob,
    input int bit_value
  );
  import "DPI-C" function void tbc_ranks_clear();
  import "DPI-C" function void tbc_ranks_push(
    input int rank,
    input int repeat_count
  );
  import "DPI-C" function void tbc_ranks_to_l(input int second_chance);
  import "DPI-C" function int tbc_l_size();
  import "DPI-C" function int tbc_lane_encode(
    input int start,
    input int count,
    input int second_chance
  );
  import "DPI-C" function int tbc_lane_byte(input int index);
  import "DPI-C" function int tbc_lane_tokens();
  import "DPI-C" function int tbc_lane_resets();
  import "DPI-C" function int tbc_lane_reset_token(input int index);

  localparam int RUN_W = 23;
  localparam int CONTEXTS = 99;
  localparam int MAX_RUN = 1 << 22;
  localparam int PROB_INIT = 2048;

  // ---------------------------------------------------------------------------
  // Clock, reset and pass counts
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n = 1'b0;
  int   passed = 0;
  int   failed = 0;
  int   in_rate = 100;
  int   out_rate = 100;
  logic feeding = 1'b0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Encoder under test
  // ---------------------------------------------------------------------------
  logic        enc_valid;
  logic        enc_ready;
  logic        enc_end;
  logic [ 6:0] enc_ctx;
  logic        enc_bit;
  logic        enc_reset;
  logic        enc_out_valid;
  logic        enc_out_ready;
  logic [ 1:0] enc_out_count;
  logic [15:0] enc_out_data;
  logic        enc_out_last;

  dbs_range_encoder #(
      .CONTEXTS(CONTEXTS)
  ) u_encoder (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(enc_valid),
      .o_ready(enc_ready),
      .i_end  (enc_end),
      .i_ctx  (enc_ctx),
      .i_bit  (enc_bit),
      .i_reset(enc_reset),
      .o_valid(enc_out_valid),
      .i_ready(enc_out_ready),
      .o_count(enc_out_count),
      .o_data (enc_out_data),
      .o_last (enc_out_last)
  );

  // ---------------------------------------------------------------------------
  // Coder under test
  // ---------------------------------------------------------------------------
  logic             tok_valid;
  logic             tok_ready;
  logic             tok_run;
  logic [RUN_W-1:0] tok_run_len;
  logic [      7:0] tok_rank;
  logic             tok_last;
  logic             cod_out_valid;
  logic             cod_out_ready;
  logic [      1:0] cod_out_count;
  logic [     15:0] cod_out_data;
  logic             cod_out_last;

  dbs_range_coder #(
      .RUN_W(RUN_W)
  ) u_coder (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_tok_valid  (tok_valid),
      .o_tok_ready  (tok_ready),
      .i_tok_run    (tok_run),
      .i_tok_run_len(tok_run_len),
      .i_tok_rank   (tok_rank),
      .i_tok_last   (tok_last),
      .o_valid      (cod_out_valid),
      .i_ready      (cod_out_ready),
      .o_count      (cod_out_count),
      .o_data       (cod_out_data),
      .o_last       (cod_out_last)
  );

  // ---------------------------------------------------------------------------
  // Stimulus queues and drivers
  // ---------------------------------------------------------------------------
  // Decision item: {end, reset, bit, ctx}
  logic [      9:0] dec_items[$];
  int               dec_sent;
  // Token entry: {run, run_len, rank, last}
  logic [RUN_W+9:0] tok_items[$];
  int               tok_sent;

  always_ff @(posedge clk) begin
    automatic int sent = dec_sent + int'(enc_valid && enc_ready);
    if (!rst_n) begin
      enc_valid <= 1'b0;
      dec_sent  <= 0;
    end else begin
      dec_sent <= sent;
      if (!enc_valid || enc_ready) begin
        if (feeding && (sent < dec_items.size()) && ($urandom_range(99) < in_rate)) begin
          enc_valid <= 1'b1;
          {enc_end, enc_reset, enc_bit, enc_ctx} <= dec_items[sent];
        end else begin
          enc_valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    automatic int sent = tok_sent + int'(tok_valid && tok_ready);
    if (!rst_n) begin
      tok_valid <= 1'b0;
      tok_sent  <= 0;
    end else begin
      tok_sent <= sent;
      if (!tok_valid || tok_ready) begin
        if (feeding && (sent < tok_items.size()) && ($urandom_range(99) < in_rate)) begin
          tok_valid <= 1'b1;
          {tok_run, tok_run_len, tok_rank, tok_last} <= tok_items[sent];
        end else begin
          tok_valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output monitors
  // ---------------------------------------------------------------------------
  byte unsigned got         [$];
  byte unsigned expected    [$];
  logic         got_last;
  int           dut_resets  [$];
  int           token_index;

  always_ff @(posedge clk) begin
    enc_out_ready <= ($urandom_range(99) < out_rate);
    cod_out_ready <= ($urandom_range(99) < out_rate);
    if (!rst_n) begin
      got_last    <= 1'b0;
      token_index <= 0;
    end else begin
      if (enc_out_valid && enc_out_ready) begin
        got.push_back(enc_out_data[7:0]);
        if (enc_out_count == 2'd2) got.push_back(enc_out_data[15:8]);
        if (enc_out_last) got_last <= 1'b1;
      end
      if (cod_out_valid && cod_out_ready) begin
        got.push_back(cod_out_data[7:0]);
        if (cod_out_count == 2'd2) got.push_back(cod_out_data[15:8]);
        if (cod_out_last) got_last <= 1'b1;
      end
      // Statistics resets as the binarizer takes its tokens
      if (u_coder.token_load && u_coder.stat_valid_r) begin
        if (u_coder.fire) dut_resets.push_back(token_index);
        token_index <= token_index + 1;
      end
    end
  end

  // Decision trace with +trace
  bit trace = 1'b0;

  always_ff @(posedge clk) begin
    if (trace && rst_n && u_coder.dec_valid_r && u_coder.enc_ready) begin
      $display("  decision end %0d ctx %0d bit %0d reset %0d", u_coder.dec_end_r,
               u_coder.dec_ctx_r, u_coder.dec_bit_r, u_coder.dec_reset_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Test execution and checks
  // ---------------------------------------------------------------------------
  task automatic start_dut();
    rst_n   = 1'b0;
    feeding = 1'b0;
    got.delete();
    dut_resets.delete();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b1;
    feeding = 1'b1;
  endtask

  task automatic wait_last(input int limit, output bit timed_out);
    int cycles = 0;
    timed_out = 0;
    while (!got_last) begin
      @(posedge clk);
      cycles++;
      if (cycles > limit) begin
        timed_out = 1;
        break;
      end
    end
    repeat (8) @(posedge clk);
    feeding = 1'b0;
  endtask

  function automatic bit same_bytes(input string name);
    if (got.size() != expected.size()) begin
      $display("FAIL %s: %0d bytes, model %0d", name, got.size(), expected.size());
    end
    for (int i = 0; i < got.size() && i < expected.size(); i++) begin
      if (got[i] != expected[i]) begin
        $display("FAIL %s: first bad byte %0d, got %02x, model %02x", name, i, got[i], expected[i]);
        return 0;
      end
    end
    return got.size() == expected.size();
  endfunction

  task automatic record(input string name, input bit ok);
    if (ok) begin
      passed++;
      $display("pass %s", name);
    end else begin
      failed++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Decision sequences
  // ---------------------------------------------------------------------------
  int              prob_table   [CONTEXTS];
  longint unsigned model_low;
  longint unsigned model_range;
  longint unsigned boundary;
  int              model_shifts;

  function automatic void decisions_start();
    dec_items.delete();
    tok_items.delete();
    tbc_rc_clear();
    for (int c = 0; c < CONTEXTS; c++) prob_table[c] = PROB_INIT;
    model_low    = 0;
    model_range  = 64'hFFFF_FFFF;
    model_shifts = 0;
  endfunction

  // Follows the interval so that bits can be chosen to keep a boundary inside
  function automatic void add_decision(input int ctx, input int bit_value, input bit reset);
    longint unsigned bound;
    dec_items.push_back({1'b0, reset, bit_value[0], 7'(ctx)});
    tbc_rc_push(bit_value, prob_table[ctx]);
    bound = (model_range >> 12) * longint'(prob_table[ctx]);
    if (bit_value != 0) begin
      model_low += bound;
      model_range -= bound;
    end else begin
      model_range = bound;
    end
    while (model_range < 64'h0100_0000) begin
      boundary     = (boundary - (model_low & ~64'hFF_FFFF)) << 8;
      model_low    = (model_low & 64'hFF_FFFF) << 8;
      model_range  = model_range << 8;
      model_shifts = model_shifts + 1;
    end
    prob_table[ctx] = tbc_prob_update(prob_table[ctx], bit_value);
    if (reset) for (int c = 0; c < CONTEXTS; c++) prob_table[c] = PROB_INIT;
  endfunction

  function automatic void decisions_finish();
    int length;
    dec_items.push_back(10'h200);
    expected.delete();
    length = tbc_rc_encode();
    for (int i = 0; i < length; i++) expected.push_back(8'(tbc_rc_byte(i)));
  endfunction

  task automatic run_encoder(input string name, input int in_pct, input int out_pct);
    bit timed_out;
    in_rate  = in_pct;
    out_rate = out_pct;
    start_dut();
    wait_last(40 * dec_items.size() + 2000, timed_out);
    if (timed_out) $display("FAIL %s: no last byte", name);
    record(name, !timed_out && same_bytes(name));
  endtask

  // Random contexts from a window of the table, bits leaning by context
  task automatic test_random_decisions(input string name, input int count, input int first_ctx,
                                       input int ctx_span, input int reset_per_mille,
                                       input int skew, input int in_pct, input int out_pct);
    decisions_start();
    for (int i = 0; i < count; i++) begin
      int ctx = first_ctx + $urandom_range(ctx_span - 1);
      int lean = (ctx * 37) % 100;
      int bit_value = ($urandom_range(99) < ((skew != 0) ? lean : 50)) ? 1 : 0;
      add_decision(ctx, bit_value, $urandom_range(999) < reset_per_mille);
    end
    decisions_finish();
    run_encoder(name, in_pct, out_pct);
  endtask

  task automatic test_constant_bits(input string name, input int bit_value);
    decisions_start();
    for (int i = 0; i < 3000; i++) add_decision(i % 3, bit_value, 1'b0);
    decisions_finish();
    run_encoder(name, 100, 100);
  endtask

  // Carry chain: every shift of the chain leaves a 0xFF byte pending. The
  // chain ends either with a carry through all of them or without one.
  task automatic test_carry_chain(input string name, input int chain, input bit with_carry,
                                  input int out_pct);
    int start_shifts;
    bit ok;
    int run_length;
    int longest_ff;
    decisions_start();
    for (int i = 0; i < 40; i++)
      add_decision($urandom_range(CONTEXTS - 1), $urandom_range(1), 1'b0);
    boundary = ((model_low >> 24) + 1) << 24;
    while (boundary >= model_low + model_range) begin
      add_decision($urandom_range(CONTEXTS - 1), $urandom_range(1), 1'b0);
      boundary = ((model_low >> 24) + 1) << 24;
    end

    start_shifts = model_shifts;
    while (model_shifts - start_shifts < chain) begin
      int ctx = $urandom_range(CONTEXTS - 1);
      longint unsigned bound = (model_range >> 12) * longint'(prob_table[ctx]);
      add_decision(ctx, (model_low + bound > boundary) ? 0 : 1, 1'b0);
    end
    for (int i = 0; i < 10000; i++) begin
      int ctx = $urandom_range(CONTEXTS - 1);
      longint unsigned bound = (model_range >> 12) * longint'(prob_table[ctx]);
      if (with_carry) begin
        add_decision(ctx, 1, 1'b0);
        if (model_low >= boundary) break;
      end else begin
        add_decision(ctx, 0, 1'b0);
        if (model_low + bound <= boundary) break;
      end
    end
    for (int i = 0; i < 30; i++)
      add_decision($urandom_range(CONTEXTS - 1), $urandom_range(1), 1'b0);
    decisions_finish();

    // The chain must really be in the stream
    run_length = 0;
    longest_ff = 0;
    foreach (expected[i]) begin
      run_length = (expected[i] == 8'hFF) ? run_length + 1 : 0;
      if (run_length > longest_ff) longest_ff = run_length;
    end
    ok = with_carry ? (tbc_rc_longest_carry() >= chain - 2) : (longest_ff >= chain - 2);
    if (!ok) begin
      $display("FAIL %s: stimulus made no chain of %0d (carry %0d, 0xFF run %0d)", name, chain,
               tbc_rc_longest_carry(), longest_ff);
      record(name, 1'b0);
    end else begin
      run_encoder(name, 100, out_pct);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Token sequences
  // ---------------------------------------------------------------------------
  typedef enum int {
    PROFILE_TEXT,
    PROFILE_RANDOM,
    PROFILE_WIDE
  } profile_e;

  int pending_run;
  int symbol_count;

  function automatic void tokens_start();
    tok_items.delete();
    dec_items.delete();
    tbc_ranks_clear();
    pending_run  = 0;
    symbol_count = 0;
  endfunction

  function automatic void add_run(input int length);
    tbc_ranks_push(0, length);
    pending_run += length;
    symbol_count += length;
  endfunction

  function automatic void add_rank(input int rank);
    tbc_ranks_push(rank, 1);
    tok_items.push_back({pending_run != 0, RUN_W'(pending_run), 8'(rank), 1'b0});
    pending_run = 0;
    symbol_count++;
  endfunction

  function automatic int draw_rank(input profile_e profile);
    int e;
    case (profile)
      PROFILE_TEXT: begin
        e = 0;
        while ((e < 7) && ($urandom_range(99) < 45)) e++;
      end
      PROFILE_RANDOM: return 1 + $urandom_range(254);
      default: e = $urandom_range(7);
    endcase
    return (1 << e) | ($urandom_range((1 << e) - 1) & ((1 << e) - 1));
  endfunction

  function automatic int draw_run(input profile_e profile);
    int e;
    case (profile)
      PROFILE_TEXT: e = $urandom_range(3);
      PROFILE_RANDOM: e = 0;
      default: e = $urandom_range(17);
    endcase
    return (1 << e) | $urandom_range((1 << e) - 1);
  endfunction

  function automatic void add_tokens(input int count, input profile_e profile);
    for (int t = 0; t < count; t++) begin
      int run_pct = (profile == PROFILE_TEXT) ? 45 : (profile == PROFILE_RANDOM) ? 3 : 30;
      if ((pending_run == 0) && ($urandom_range(99) < run_pct)) add_run(draw_run(profile));
      else add_rank(draw_rank(profile));
    end
  endfunction

  // The entries end with the last token, then the model codes the quarter
  function automatic void tokens_finish();
    int length;
    if (pending_run != 0) begin
      tok_items.push_back({1'b1, RUN_W'(pending_run), 8'd0, 1'b1});
    end else begin
      tok_items[tok_items.size()-1][0] = 1'b1;
    end
    tbc_ranks_to_l(0);
    expected.delete();
    length = tbc_lane_encode(0, symbol_count, 0);
    for (int i = 0; i < length; i++) expected.push_back(8'(tbc_lane_byte(i)));
  endfunction

  // Steers the averages of the reset rule onto its threshold: each token's
  // cost class is picked to bring |S - L| closest to 163840 from below, and a
  // class that lands exactly on it is taken. Returns the token indices that
  // hit the threshold exactly.
  function automatic void add_threshold_tokens(input int hits_wanted, ref int hits[$]);
    longint fast = 131072;
    longint slow = 131072;
    int     count = 0;
    int     token = 0;
    bit     after_run = 0;
    while (hits.size() < hits_wanted) begin
      int     best = 1;
      longint best_gap = -1;
      bit     exact = 0;
      for (int a = 0; a <= 8; a++) begin
        longint f = fast + ((longint'(a) * 65536 - fast) >>> 5);
        longint s = slow + ((longint'(a) * 65536 - slow) >>> 10);
        longint g = (f > s) ? f - s : s - f;
        if ((a == 0) && after_run) continue;
        if ((count >= 1023) && (g == 163840)) begin
          best  = a;
          exact = 1;
          break;
        end
        if ((g < 163840) && (g > best_gap)) begin
          best     = a;
          best_gap = g;
        end
      end
      if (best == 0) add_run(1 + $urandom_range(3));
      else add_rank((1 << (best - 1)) + $urandom_range((1 << (best - 1)) - 1));
      after_run = (best == 0);
      fast = fast + ((longint'(best) * 65536 - fast) >>> 5);
      slow = slow + ((longint'(best) * 65536 - slow) >>> 10);
      if (count < 1024) count++;
      if (exact) hits.push_back(token);
      if ((count == 1024) && (((fast > slow) ? fast - slow : slow - fast) >= 163840)) begin
        slow  = fast;
        count = 0;
      end
      token++;
    end
  endfunction

  function automatic string index_list(input int values[$]);
    string text = "";
    foreach (values[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", values[i])};
    return text;
  endfunction

  task automatic run_coder(input string name, input int in_pct, input int out_pct);
    bit timed_out;
    bit ok;
    in_rate  = in_pct;
    out_rate = out_pct;
    start_dut();
    wait_last(100 * tok_items.size() + 5000, timed_out);
    if (timed_out) $display("FAIL %s: no last byte", name);
    ok = !timed_out && same_bytes(name);
    if (dut_resets.size() != tbc_lane_resets()) begin
      $display("FAIL %s: %0d statistics resets, model %0d", name, dut_resets.size(),
               tbc_lane_resets());
      ok = 0;
    end else begin
      foreach (dut_resets[i]) begin
        if (dut_resets[i] != tbc_lane_reset_token(i)) begin
          $display("FAIL %s: reset %0d after token %0d, model %0d", name, i, dut_resets[i],
                   tbc_lane_reset_token(i));
          ok = 0;
        end
      end
    end
    if (ok && (tbc_lane_resets() != 0)) begin
      $display("     %s: resets after tokens %s", name, index_list(dut_resets));
    end
    record(name, ok);
  endtask

  task automatic test_tokens(input string name, input int count, input profile_e profile,
                             input int in_pct, input int out_pct);
    tokens_start();
    add_tokens(count, profile);
    tokens_finish();
    run_coder(name, in_pct, out_pct);
  endtask

  // ---------------------------------------------------------------------------
  // Test list
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    trace = $test$plusargs("trace");

    // Decisions
    test_random_decisions("enc_random_full_rate", 20000, 0, CONTEXTS, 1, 1, 100, 100);
    test_random_decisions("enc_random_stalls", 20000, 0, CONTEXTS, 1, 1, 60, 40);
    test_random_decisions("enc_two_contexts_resets", 8000, 0, 2, 50, 1, 100, 100);
    test_random_decisions("enc_one_context_resets", 8000, 40, 1, 100, 0, 80, 70);
    test_random_decisions("enc_single_decision", 1, 0, CONTEXTS, 0, 0, 100, 100);
    test_random_decisions("enc_flush_only", 0, 0, CONTEXTS, 0, 0, 100, 100);
    test_random_decisions("enc_slow_output", 5000, 0, CONTEXTS, 2, 1, 100, 5);
    test_constant_bits("enc_all_zero_bits", 0);
    test_constant_bits("enc_all_one_bits", 1);

    // Carry chains
    test_carry_chain("carry_chain_4", 4, 1'b1, 100);
    test_carry_chain("carry_chain_40", 40, 1'b1, 100);
    test_carry_chain("carry_chain_600", 600, 1'b1, 100);
    test_carry_chain("carry_chain_600_slow", 600, 1'b1, 15);
    test_carry_chain("carry_chain_3000", 3000, 1'b1, 70);
    test_carry_chain("ff_chain_40", 40, 1'b0, 100);
    test_carry_chain("ff_chain_1500", 1500, 1'b0, 50);
    test_carry_chain("ff_chain_7", 7, 1'b0, 30);

    // Tokens
    test_tokens("tok_text", 6000, PROFILE_TEXT, 100, 100);
    test_tokens("tok_text_stalls", 4000, PROFILE_TEXT, 50, 50);
    test_tokens("tok_random", 3000, PROFILE_RANDOM, 100, 100);
    test_tokens("tok_wide", 3000, PROFILE_WIDE, 70, 80);

    tokens_start();
    add_tokens(2500, PROFILE_TEXT);
    add_tokens(2500, PROFILE_RANDOM);
    add_tokens(2500, PROFILE_TEXT);
    tokens_finish();
    run_coder("tok_text_random_text_resets", 100, 100);

    begin
      int hits[$];
      automatic bit found = 1;
      tokens_start();
      add_threshold_tokens(2, hits);
      add_tokens(50, PROFILE_TEXT);
      tokens_finish();
      foreach (hits[i]) begin
        automatic bit seen = 0;
        for (int k = 0; k < tbc_lane_resets(); k++) seen |= (tbc_lane_reset_token(k) == hits[i]);
        found &= seen;
      end
      if (!found) begin
        $display("FAIL tok_reset_exact_gap: model resets %0d do not include the hits %s",
                 tbc_lane_resets(), index_list(hits));
        record("tok_reset_exact_gap", 1'b0);
      end else begin
        run_coder("tok_reset_exact_gap", 100, 100);
      end
    end

    tokens_start();
    add_rank(1);
    tokens_finish();
    run_coder("tok_single_rank_1", 100, 100);

    tokens_start();
    add_rank(255);
    tokens_finish();
    run_coder("tok_single_rank_255", 100, 100);

    tokens_start();
    add_run(1);
    tokens_finish();
    run_coder("tok_single_run_1", 100, 100);

    tokens_start();
    add_run(MAX_RUN);
    tokens_finish();
    run_coder("tok_longest_run", 100, 100);

    tokens_start();
    add_run(MAX_RUN - 1);
    add_rank(200);
    tokens_finish();
    run_coder("tok_long_run_then_rank", 100, 100);

    $display("range_coder: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
