// =============================================================================
// dbs_mtf_rle.sv
// Move-to-front recoder with zero-run tokens
// =============================================================================

module dbs_mtf_rle
  import dbs_pkg::*;
#(
    parameter  int unsigned RUN_W   = 23,
    localparam int unsigned SYMBOLS = 1 << SYM_W,
    localparam int unsigned GROUP   = 16,
    localparam int unsigned GROUPS  = SYMBOLS / GROUP
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_mtf_sc,

    // Symbols of L
    input  logic             i_sym_valid,
    output logic             o_sym_ready,
    input  logic [SYM_W-1:0] i_sym,
    input  logic             i_sym_last,

    // Token entries: an optional run, then an optional rank
    output logic             o_tok_valid,
    input  logic             i_tok_ready,
    output logic             o_tok_run,
    output logic [RUN_W-1:0] o_tok_run_len,
    output logic [SYM_W-1:0] o_tok_rank,
    output logic             o_tok_last
);

  // The whole pipeline moves in lockstep. i_tok_ready comes from a FIFO's
  // occupancy register, so it reaches no further back than the symbol port.
  logic advance;

  assign advance     = i_tok_ready;
  assign o_sym_ready = advance;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // Three symbols are in flight. The compare stage finds its symbol in the
  // list, the prefix stage turns that position into a thermometer, and the
  // update stage moves its symbol. Every position vector in flight is moved
  // along with the list entries at the update edge, so it always refers to
  // the list as it will be when its symbol reaches the update stage.
  logic [  SYM_W-1:0] list_r          [SYMBOLS];
  logic               flag_r;

  logic               compare_valid_r;
  logic [  SYM_W-1:0] compare_sym_r;
  logic               compare_last_r;

  logic               prefix_valid_r;
  logic [  SYM_W-1:0] prefix_sym_r;
  logic               prefix_last_r;
  logic [SYMBOLS-1:0] prefix_match_r;
  logic [ GROUPS-1:0] prefix_group_r;

  logic               update_valid_r;
  logic [  SYM_W-1:0] update_sym_r;
  logic               update_last_r;
  logic [SYMBOLS-1:0] update_below_r;

  logic               rank_valid_r;
  logic [  SYM_W-1:0] rank_r;
  logic               rank_last_r;
  logic [  RUN_W-1:0] run_r;

  // ---------------------------------------------------------------------------
  // Update stage: list move of the symbol whose position is known
  // ---------------------------------------------------------------------------
  // update_below_r[j] is set for every index j up to the symbol's rank
  logic [SYMBOLS-1:0] shift_up;
  logic               flag_on;
  logic               move;
  logic               to_second;
  logic               insert_first;
  logic               insert_second;
  logic [SYMBOLS-1:0] update_match;
  logic [  SYM_W-1:0] update_rank;

  // Plain move-to-front behaves as second chance with the flag always set
  assign flag_on       = !i_mtf_sc || flag_r;
  assign move          = update_valid_r && update_below_r[1] && (update_below_r[2] || flag_on);
  assign to_second     = !flag_on;
  assign insert_first  = move && !to_second;
  assign insert_second = move && to_second;

  always_comb begin
    shift_up    = '0;
    shift_up[1] = insert_first;
    for (int j = 2; j < SYMBOLS; j++) begin
      shift_up[j] = move && update_below_r[j];
    end
  end

  assign update_match = update_below_r & ~(update_below_r >> 1);

  always_comb begin
    update_rank = '0;
    for (int j = 0; j < SYMBOLS; j++) begin
      update_rank = update_rank | (update_match[j] ? SYM_W'(j) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Prefix stage: position as a thermometer, moved along with the list
  // ---------------------------------------------------------------------------
  logic [SYMBOLS-1:0] prefix_below;
  logic [SYMBOLS-1:0] prefix_below_fixed;
  logic               prefix_same;
  logic [ GROUPS-1:0] group_below;
  logic [  GROUP-1:0] local_below;

  // The suffix OR is split into 16-entry groups, and the compare stage
  // registers the group hits. A mapper that trades depth for area can then
  // chain at most 16 inputs, which keeps this stage short.
  always_comb begin
    group_below = prefix_group_r;
    for (int step = 1; step < GROUPS; step = step * 2) begin
      group_below = group_below | (group_below >> step);
    end
    for (int g = 0; g < GROUPS; g++) begin
      local_below = prefix_match_r[g*GROUP+:GROUP];
      for (int step = 1; step < GROUP; step = step * 2) begin
        local_below = local_below | (local_below >> step);
      end
      if (g < GROUPS - 1) local_below = local_below | {GROUP{group_below[g+1]}};
      prefix_below[g*GROUP+:GROUP] = local_below;
    end
  end

  // A symbol equal to the one being moved lands exactly at its new index
  assign prefix_same = (prefix_sym_r == update_sym_r);

  always_comb begin
    if (move && prefix_same) begin
      prefix_below_fixed    = '0;
      prefix_below_fixed[0] = 1'b1;
      prefix_below_fixed[1] = insert_second;
    end else begin
      prefix_below_fixed[0] = prefix_below[0];
      for (int j = 1; j < SYMBOLS; j++) begin
        prefix_below_fixed[j] = shift_up[j] ? prefix_below[j-1] : prefix_below[j];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Compare stage: match against the list, moved along with the list
  // ---------------------------------------------------------------------------
  logic [SYMBOLS-1:0] match_raw;
  logic [SYMBOLS-1:0] match_fixed;
  logic [ GROUPS-1:0] group_hit;
  logic               compare_same;

  always_comb begin
    for (int j = 0; j < SYMBOLS; j++) begin
      match_raw[j] = (list_r[j] == compare_sym_r);
    end
  end

  assign compare_same = (compare_sym_r == update_sym_r);

  always_comb begin
    match_fixed[0] = insert_first ? compare_same : match_raw[0];
    match_fixed[1] = insert_second ? compare_same : (shift_up[1] ? match_raw[0] : match_raw[1]);
    for (int j = 2; j < SYMBOLS; j++) begin
      match_fixed[j] = shift_up[j] ? match_raw[j-1] : match_raw[j];
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_hit[g] = |match_fixed[g*GROUP+:GROUP];
    end
  end

  // ---------------------------------------------------------------------------
  // List and pipeline registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < SYMBOLS; j++) begin
        list_r[j] <= SYM_W'(j);
      end
      flag_r <= 1'b1;
    end else if (advance) begin
      list_r[0] <= insert_first ? update_sym_r : list_r[0];
      list_r[1] <= insert_second ? update_sym_r : (shift_up[1] ? list_r[0] : list_r[1]);
      for (int j = 2; j < SYMBOLS; j++) begin
        if (shift_up[j]) list_r[j] <= list_r[j-1];
      end
      if (update_valid_r) flag_r <= update_below_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compare_valid_r <= 1'b0;
      prefix_valid_r  <= 1'b0;
      update_valid_r  <= 1'b0;
      rank_valid_r    <= 1'b0;
    end else if (advance) begin
      compare_valid_r <= i_sym_valid;
      prefix_valid_r  <= compare_valid_r;
      update_valid_r  <= prefix_valid_r;
      rank_valid_r    <= update_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      compare_sym_r  <= i_sym;
      compare_last_r <= i_sym_last;
      prefix_sym_r   <= compare_sym_r;
      prefix_last_r  <= compare_last_r;
      prefix_match_r <= compare_valid_r ? match_fixed : '0;
      prefix_group_r <= compare_valid_r ? group_hit : '0;
      update_sym_r   <= prefix_sym_r;
      update_last_r  <= prefix_last_r;
      update_below_r <= prefix_valid_r ? prefix_below_fixed : '0;
      rank_r         <= update_rank;
      rank_last_r    <= update_last_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Zero runs
  // ---------------------------------------------------------------------------
  logic rank_zero;

  assign rank_zero     = (rank_r == '0);
  assign o_tok_valid   = rank_valid_r && (!rank_zero || rank_last_r);
  assign o_tok_run     = rank_zero || (run_r != '0);
  assign o_tok_run_len = rank_zero ? run_r + 1'b1 : run_r;
  assign o_tok_rank    = rank_r;
  assign o_tok_last    = rank_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= '0;
    end else if (advance && rank_valid_r) begin
      run_r <= (rank_zero && !rank_last_r) ? run_r + 1'b1 : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [GROUPS-1:0] group_check;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_check[g] = |prefix_match_r[g*GROUP+:GROUP];
    end
  end

  a_group_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      prefix_valid_r |-> (prefix_group_r == group_check));

  a_match_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prefix_valid_r |-> $onehot(
      prefix_match_r
  ));

  a_below_thermometer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update_valid_r |-> (update_below_r[0] && (((update_below_r >> 1) & ~update_below_r) == '0)));

  a_tok_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_tok_valid && !i_tok_ready) |=>
      (o_tok_valid && $stable(
      {o_tok_run, o_tok_run_len, o_tok_rank, o_tok_last}
  )));

  a_run_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tok_valid |-> (o_tok_run_len <= RUN_W'(1 << (RUN_W - 1))));

  a_entry_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tok_valid |-> (o_tok_run || (o_tok_rank != '0)));

  a_run_has_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_tok_valid && o_tok_run) |-> (o_tok_run_len != '0));
`endif

endmodule
