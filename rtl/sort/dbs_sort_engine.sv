// =============================================================================
// dbs_sort_engine.sv
// Four-lane limited-order sort transform
// =============================================================================

module dbs_sort_engine
  import dbs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Command and result
    input  logic      i_cmd_valid,
    output logic      o_cmd_ready,
    input  sort_cmd_t i_cmd,
    output logic      o_res_valid,
    input  logic      i_res_ready,
    output sort_res_t o_res,
    input  logic      i_stop,
    output logic      o_idle,

    // Read streams, one per lane
    output logic     [LANES-1:0] o_rd_req_valid,
    input  logic     [LANES-1:0] i_rd_req_ready,
    output rd_req_t  [LANES-1:0] o_rd_req,
    input  logic     [LANES-1:0] i_rd_data_valid,
    output logic     [LANES-1:0] o_rd_data_ready,
    input  rd_data_t [LANES-1:0] i_rd_data,
    output logic     [LANES-1:0] o_rd_cancel,
    input  logic     [LANES-1:0] i_rd_busy,

    // Write streams, one per lane
    output logic     [LANES-1:0]               o_wr_cmd_valid,
    input  logic     [LANES-1:0]               i_wr_cmd_ready,
    output wr_cmd_t  [LANES-1:0]               o_wr_cmd,
    output logic     [LANES-1:0]               o_wr_data_valid,
    input  logic     [LANES-1:0]               i_wr_data_ready,
    output wr_data_t [LANES-1:0]               o_wr_data,
    input  logic     [LANES-1:0]               i_wr_resp_valid,
    input  logic     [LANES-1:0]               i_wr_resp_err,
    input  logic     [LANES-1:0][WR_CNT_W-1:0] i_wr_inflight
);

  localparam int REC_BYTES = MAX_ORDER + 1;
  localparam int REC_W = REC_BYTES * SYM_W;
  localparam int HEAD_W = MAX_ORDER * SYM_W;

  // ---------------------------------------------------------------------------
  // Controller
  // ---------------------------------------------------------------------------
  logic [ ADDR_W-1:0]                        src;
  logic [  BLK_W-1:0]                        block_n;
  logic [ORDER_W-1:0]                        order;
  logic [  JOB_W-1:0]                        job;
  logic [    LANES:0][BLK_W-1:0]             quarter_bound;
  logic [  LANES-1:0][BLK_W-1:0]             quarter_count;
  logic [  BLK_W-1:0]                        last_position;
  logic [        2:0]                        pass;
  logic                                      key_pass;
  logic                                      key_source;
  logic [ ADDR_W-1:0]                        in_base;
  logic [ ADDR_W-1:0]                        out_base;
  logic [  BLK_W-1:0]                        mark_slot;
  logic                                      pre_start;
  logic                                      key_start;
  logic                                      lane_start;
  logic                                      run;
  logic                                      halt;

  logic [  LANES-1:0]                        pre_done;
  logic [  LANES-1:0]                        key_quiet;
  logic [  LANES-1:0]                        lane_done;
  logic [  LANES-1:0]                        lane_quiet;
  logic [  LANES-1:0][CRC_W-1:0]             quarter_crc;
  logic [  LANES-1:0]                        mark_valid;
  logic [  LANES-1:0][BLK_W-1:0]             mark_new;

  logic                                      section_rd_en;
  logic [  SYM_W-1:0]                        section_rd_bin;
  logic [  LANES-1:0][LANES-1:0][HIST_W-1:0] section_count;
  logic                                      section_clear_en;
  logic [  SYM_W-1:0]                        section_clear_bin;

  logic                                      table_valid;
  logic [  SYM_W-1:0]                        table_bucket;
  logic [  LANES-1:0][BLK_W-1:0]             table_start;
  logic [  LANES-1:0][BLK_W-1:0]             table_limit;

  dbs_sort_ctrl u_ctrl (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cmd_valid        (i_cmd_valid),
      .o_cmd_ready        (o_cmd_ready),
      .i_cmd              (i_cmd),
      .o_res_valid        (o_res_valid),
      .i_res_ready        (i_res_ready),
      .o_res              (o_res),
      .i_stop             (i_stop),
      .o_idle             (o_idle),
      .o_src              (src),
      .o_n                (block_n),
      .o_order            (order),
      .o_job              (job),
      .o_quarter_start    (quarter_bound),
      .o_quarter_count    (quarter_count),
      .o_last_position    (last_position),
      .o_pass             (pass),
      .o_key_pass         (key_pass),
      .o_key_source       (key_source),
      .o_in_base          (in_base),
      .o_out_base         (out_base),
      .o_mark_slot        (mark_slot),
      .o_pre_start        (pre_start),
      .o_key_start        (key_start),
      .o_lane_start       (lane_start),
      .o_run              (run),
      .o_halt             (halt),
      .i_pre_done         (pre_done),
      .i_key_quiet        (key_quiet),
      .i_lane_done        (lane_done),
      .i_lane_quiet       (lane_quiet),
      .i_crc              (quarter_crc),
      .i_mark_valid       (mark_valid),
      .i_mark_slot        (mark_new),
      .o_section_rd_en    (section_rd_en),
      .o_section_rd_bin   (section_rd_bin),
      .i_section_count    (section_count),
      .o_section_clear_en (section_clear_en),
      .o_section_clear_bin(section_clear_bin),
      .o_table_valid      (table_valid),
      .o_table_bucket     (table_bucket),
      .o_table_start      (table_start),
      .o_table_limit      (table_limit)
  );

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  logic [HEAD_W-1:0]             head;
  logic                          head_valid;

  // Only lane 0 captures the block head, and the other lanes tie it to zero.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ LANES-1:0][HEAD_W-1:0] key_head;
  logic [ LANES-1:0]             key_head_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head       = key_head[0];
  assign head_valid = key_head_valid[0];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic                           rec_valid;
    logic                           rec_ready;
    logic    [REC_W-1:0]            rec;
    logic                           rec_mark;
    logic    [LANES-1:0]            key_hist_valid;
    logic    [LANES-1:0][SYM_W-1:0] key_hist_bin;
    logic    [LANES-1:0]            lane_hist_valid;
    logic    [SYM_W-1:0]            lane_hist_bin;

    logic                           key_rd_req_valid;
    rd_req_t                        key_rd_req;
    logic                           key_rd_data_ready;
    logic                           key_rd_cancel;
    logic                           lane_rd_req_valid;
    rd_req_t                        lane_rd_req;
    logic                           lane_rd_data_ready;
    logic                           lane_rd_cancel;

    dbs_key_former #(
        .LANE     (lane),
        .REC_BYTES(REC_BYTES)
    ) u_key_former (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_src          (src),
        .i_n            (block_n),
        .i_order        (order),
        .i_quarter_first(quarter_bound[lane]),
        .i_quarter_count(quarter_count[lane]),
        .i_job          (job),
        .i_mark_slot    (last_position),
        .i_pre_start    (pre_start),
        .i_rec_start    (key_start),
        .i_stop         (halt),
        .o_pre_done     (pre_done[lane]),
        .o_quiet        (key_quiet[lane]),
        .o_crc          (quarter_crc[lane]),
        .i_head         (head),
        .i_head_valid   (head_valid),
        .o_head         (key_head[lane]),
        .o_head_valid   (key_head_valid[lane]),
        .o_hist_valid   (key_hist_valid),
        .o_hist_bin     (key_hist_bin),
        .o_rec_valid    (rec_valid),
        .i_rec_ready    (rec_ready),
        .o_rec          (rec),
        .o_rec_mark     (rec_mark),
        .o_rd_req_valid (key_rd_req_valid),
        .i_rd_req_ready (i_rd_req_ready[lane] && key_source),
        .o_rd_req       (key_rd_req),
        .i_rd_data_valid(i_rd_data_valid[lane] && key_source),
        .o_rd_data_ready(key_rd_data_ready),
        .i_rd_data      (i_rd_data[lane]),
        .o_rd_cancel    (key_rd_cancel),
        .i_rd_busy      (i_rd_busy[lane])
    );

    dbs_scatter_lane #(
        .LANE     (lane),
        .REC_BYTES(REC_BYTES)
    ) u_scatter_lane (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_pass         (pass),
        .i_key_pass     (key_pass),
        .i_in_base      (in_base),
        .i_out_base     (out_base),
        .i_quarter_start(quarter_bound),
        .i_quarter_count(quarter_count[lane]),
        .i_mark_slot    (mark_slot),
        .i_job          (job),
        .i_start        (lane_start),
        .i_run          (run),
        .i_stop         (halt),
        .o_done         (lane_done[lane]),
        .o_quiet        (lane_quiet[lane]),
        .i_table_valid  (table_valid),
        .i_table_bucket (table_bucket),
        .i_table_start  (table_start[lane]),
        .i_table_limit  (table_limit[lane]),
        .i_key_valid    (rec_valid),
        .o_key_ready    (rec_ready),
        .i_key_rec      (rec),
        .i_key_mark     (rec_mark),
        .o_hist_valid   (lane_hist_valid),
        .o_hist_bin     (lane_hist_bin),
        .o_mark_valid   (mark_valid[lane]),
        .o_mark_slot    (mark_new[lane]),
        .o_rd_req_valid (lane_rd_req_valid),
        .i_rd_req_ready (i_rd_req_ready[lane] && !key_source),
        .o_rd_req       (lane_rd_req),
        .i_rd_data_valid(i_rd_data_valid[lane] && !key_source),
        .o_rd_data_ready(lane_rd_data_ready),
        .i_rd_data      (i_rd_data[lane]),
        .o_rd_cancel    (lane_rd_cancel),
        .i_rd_busy      (i_rd_busy[lane]),
        .o_wr_cmd_valid (o_wr_cmd_valid[lane]),
        .i_wr_cmd_ready (i_wr_cmd_ready[lane]),
        .o_wr_cmd       (o_wr_cmd[lane]),
        .o_wr_data_valid(o_wr_data_valid[lane]),
        .i_wr_data_ready(i_wr_data_ready[lane]),
        .o_wr_data      (o_wr_data[lane]),
        .i_wr_resp_valid(i_wr_resp_valid[lane]),
        .i_wr_resp_err  (i_wr_resp_err[lane]),
        .i_wr_inflight  (i_wr_inflight[lane])
    );

    // Read stream of the lane: key former in the pre-read and the first pass,
    // record reader in the later passes
    assign o_rd_req_valid[lane]  = key_source ? key_rd_req_valid : lane_rd_req_valid;
    assign o_rd_req[lane]        = key_source ? key_rd_req : lane_rd_req;
    assign o_rd_data_ready[lane] = key_source ? key_rd_data_ready : lane_rd_data_ready;
    assign o_rd_cancel[lane]     = key_source ? key_rd_cancel : lane_rd_cancel;

    // Histogram sections of the lane
    for (genvar section = 0; section < LANES; section++) begin : g_section
      dbs_sort_histogram u_histogram (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_inc_valid(key_hist_valid[section] || lane_hist_valid[section]),
          .i_inc_bin  (key_hist_valid[section] ? key_hist_bin[section] : lane_hist_bin),
          .i_rd_en    (section_rd_en),
          .i_rd_bin   (section_rd_bin),
          .o_rd_count (section_count[lane][section]),
          .i_clear_en (section_clear_en),
          .i_clear_bin(section_clear_bin)
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    a_one_count_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !((g_lane[lane].key_hist_valid != '0) && (g_lane[lane].lane_hist_valid != '0)));

    a_source_requests :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(key_source ? g_lane[lane].lane_rd_req_valid : g_lane[lane].key_rd_req_valid));
  end
`endif

endmodule
