// =============================================================================
// dbs_cover_bind.sv
// Test plan cover points bound into the engine
// =============================================================================

// The cover modules sit with their bind statements, so the coverage build
// adds one file.
/* verilator lint_off DECLFILENAME */

// -----------------------------------------------------------------------------
// Sort control
// -----------------------------------------------------------------------------

module dbs_cover_sort_ctrl (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_one_bucket,
    input logic i_short_block,
    input logic i_partial_burst,
    input logic i_single_pass
);

  // Every record of the block falls into one bucket
  c_constant_block :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_one_bucket);

  c_block_below_order :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_short_block);

  c_length_not_burst_multiple :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_partial_burst);

  c_order1_single_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_single_pass);

endmodule

bind dbs_sort_ctrl dbs_cover_sort_ctrl u_cover_sort_ctrl (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_one_bucket   (stage_valid_r[SWEEP_STAGES] && !sweep_setup_r && (hist_s5_r == cmd_r.n)
                     && (cmd_r.n != '0)),
    .i_short_block(i_cmd_valid && o_cmd_ready && (i_cmd.n < BLK_W'(i_cmd.order))),
    .i_partial_burst(i_cmd_valid && o_cmd_ready && (i_cmd.n[8:0] != '0)),
    .i_single_pass(i_cmd_valid && o_cmd_ready && (i_cmd.order == ORDER_W'(1)))
);

// -----------------------------------------------------------------------------
// Scatter lane
// -----------------------------------------------------------------------------

module dbs_cover_scatter (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_fifo_full
);

  // The lane counts its flush FIFO as full at the level where it keeps the
  // last lines free for writes already in flight
  c_flush_fifo_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fifo_full);

endmodule

bind dbs_scatter_lane dbs_cover_scatter u_cover_scatter (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_fifo_full(!room_r)
);

// -----------------------------------------------------------------------------
// Range coder
// -----------------------------------------------------------------------------

module dbs_cover_coder (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stats_reset
);

  c_statistics_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stats_reset);

endmodule

bind dbs_range_coder dbs_cover_coder u_cover_coder (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_stats_reset(fire)
);

module dbs_cover_encoder (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_carry_run
);

  // A carry resolves a cached byte followed by at least one 0xFF byte
  c_carry_through_ff_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_carry_run);

endmodule

bind dbs_range_encoder dbs_cover_encoder u_cover_encoder (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_carry_run(event_pop && first_resolve && first_carry && (pending_r > LEN_W'(1)))
);

// -----------------------------------------------------------------------------
// Job queue and scheduler
// -----------------------------------------------------------------------------

module dbs_cover_queue (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ring_full
);

  c_completion_ring_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ring_full);

endmodule

bind dbs_job_queue dbs_cover_queue u_cover_queue (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_ring_full(i_cmpl_valid
                 && (RING_IDX_W'(cmpl_next_r - i_cfg.cq_cons) == RING_IDX_W'(RING_ENTRIES)))
);

module dbs_cover_sched (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort_sorting
);

  c_abort_running_job :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_abort_sorting);

endmodule

bind dbs_block_sched dbs_cover_sched u_cover_sched (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_abort_sorting(sort_active_r && (i_halt_abort
                     || (i_abort_valid && (i_abort_job == sort_cmd_r.job))))
);

// -----------------------------------------------------------------------------
// Top
// -----------------------------------------------------------------------------

module dbs_cover_top (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pass_slverr
);

  // SLVERR on a sort lane stream while the sort engine holds a block
  c_slverr_mid_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_slverr);

endmodule

bind dbs_top dbs_cover_top u_cover_top (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_pass_slverr(mem_err_valid && (mem_err.resp == 2'b10) && (mem_err.stream < 4'(LANES))
                   && !sort_idle)
);

/* verilator lint_on DECLFILENAME */
