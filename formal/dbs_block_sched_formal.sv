// =============================================================================
// dbs_block_sched_formal.sv
// Formal harness of the block scheduler completions
// =============================================================================

module dbs_block_sched_formal
  import dbs_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic      [ ADDR_W-1:0] i_scratch_base,
    input logic      [BCODE_W-1:0] i_scratch_block,
    input logic                    i_halt_abort,
    input logic                    i_job_valid,
    input job_t                    i_job,
    input logic                    i_cmpl_ready,
    input logic                    i_abort_valid,
    input logic      [  JOB_W-1:0] i_abort_job,
    input logic                    i_mem_err_valid,
    input mem_err_t                i_mem_err,
    input logic      [   JOBS-1:0] i_job_busy,
    input logic                    i_sort_cmd_ready,
    input logic                    i_sort_res_valid,
    input sort_res_t               i_sort_res,
    input logic                    i_sort_idle,
    input logic      [  LANES-1:0] i_code_cmd_ready,
    input logic      [  LANES-1:0] i_code_res_valid,
    input code_res_t [  LANES-1:0] i_code_res,
    input logic                    i_writer_cmd_ready,
    input logic                    i_writer_res_valid,
    input logic                    i_writer_res_stopped
);

  localparam int unsigned IDX_W = RING_IDX_W;
  localparam int unsigned OPEN_W = 3;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      idle;
  logic        [CYCLE_W-1:0] sort_cycles;
  logic        [CYCLE_W-1:0] code_cycles;
  sort_cmd_t                 sort_cmd;
  logic                      sort_stop;
  code_cmd_t   [  LANES-1:0] code_cmd;
  logic        [  LANES-1:0] code_stop;
  writer_cmd_t               writer_cmd;
  logic                      writer_stop;
  logic                      sort_res_ready;
  logic        [  LANES-1:0] code_res_ready;
  logic                      writer_res_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      job_ready;
  logic                      cmpl_valid;
  cmpl_t                     cmpl;
  logic                      sort_cmd_valid;
  logic        [  LANES-1:0] code_cmd_valid;
  logic                      writer_cmd_valid;
  writer_res_t               writer_res;

  dbs_block_sched u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_scratch_base    (i_scratch_base),
      .i_scratch_block   (i_scratch_block),
      .i_halt_abort      (i_halt_abort),
      .i_job_valid       (i_job_valid),
      .o_job_ready       (job_ready),
      .i_job             (i_job),
      .o_cmpl_valid      (cmpl_valid),
      .i_cmpl_ready      (i_cmpl_ready),
      .o_cmpl            (cmpl),
      .i_abort_valid     (i_abort_valid),
      .i_abort_job       (i_abort_job),
      .i_mem_err_valid   (i_mem_err_valid),
      .i_mem_err         (i_mem_err),
      .i_job_busy        (i_job_busy),
      .o_idle            (idle),
      .o_sort_cycles     (sort_cycles),
      .o_code_cycles     (code_cycles),
      .o_sort_cmd_valid  (sort_cmd_valid),
      .i_sort_cmd_ready  (i_sort_cmd_ready),
      .o_sort_cmd        (sort_cmd),
      .i_sort_res_valid  (i_sort_res_valid),
      .o_sort_res_ready  (sort_res_ready),
      .i_sort_res        (i_sort_res),
      .o_sort_stop       (sort_stop),
      .i_sort_idle       (i_sort_idle),
      .o_code_cmd_valid  (code_cmd_valid),
      .i_code_cmd_ready  (i_code_cmd_ready),
      .o_code_cmd        (code_cmd),
      .i_code_res_valid  (i_code_res_valid),
      .o_code_res_ready  (code_res_ready),
      .i_code_res        (i_code_res),
      .o_code_stop       (code_stop),
      .o_writer_cmd_valid(writer_cmd_valid),
      .i_writer_cmd_ready(i_writer_cmd_ready),
      .o_writer_cmd      (writer_cmd),
      .i_writer_res_valid(i_writer_res_valid),
      .o_writer_res_ready(writer_res_ready),
      .i_writer_res      (writer_res),
      .o_writer_stop     (writer_stop)
  );

  // ---------------------------------------------------------------------------
  // Handshakes and running counts
  // ---------------------------------------------------------------------------
  logic                             job_fire;
  logic                             cmpl_fire;
  logic                             sort_cmd_fire;
  logic                             sort_res_fire;
  logic    [ LANES-1:0]             code_cmd_fire;
  logic    [ LANES-1:0]             code_res_fire;
  logic                             writer_cmd_fire;
  logic                             writer_res_fire;

  logic    [ IDX_W-1:0]             job_count_r;
  logic    [ IDX_W-1:0]             cmpl_count_r;
  logic    [OPEN_W-1:0]             sort_open_r;
  logic    [ LANES-1:0][OPEN_W-1:0] code_open_r;
  logic    [OPEN_W-1:0]             writer_open_r;
  logic    [ JOB_W-1:0]             writer_job_r;
  status_e [  JOBS-1:0]             pre_status_r;

  assign job_fire           = i_job_valid && job_ready;
  assign cmpl_fire          = cmpl_valid && i_cmpl_ready;
  assign sort_cmd_fire      = sort_cmd_valid && i_sort_cmd_ready;
  assign sort_res_fire      = i_sort_res_valid && sort_res_ready;
  assign code_cmd_fire      = code_cmd_valid & i_code_cmd_ready;
  assign code_res_fire      = i_code_res_valid & code_res_ready;
  assign writer_cmd_fire    = writer_cmd_valid && i_writer_cmd_ready;
  assign writer_res_fire    = i_writer_res_valid && writer_res_ready;

  // The writer answers with the job of its command
  assign writer_res.job     = writer_job_r;
  assign writer_res.stopped = i_writer_res_stopped;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_count_r   <= '0;
      cmpl_count_r  <= '0;
      sort_open_r   <= '0;
      code_open_r   <= '0;
      writer_open_r <= '0;
    end else begin
      job_count_r   <= job_count_r + IDX_W'(job_fire);
      cmpl_count_r  <= cmpl_count_r + IDX_W'(cmpl_fire);
      sort_open_r   <= sort_open_r + OPEN_W'(sort_cmd_fire) - OPEN_W'(sort_res_fire);
      writer_open_r <= writer_open_r + OPEN_W'(writer_cmd_fire) - OPEN_W'(writer_res_fire);
      for (int lane = 0; lane < LANES; lane++) begin
        code_open_r[lane] <= code_open_r[lane] + OPEN_W'(code_cmd_fire[lane])
                           - OPEN_W'(code_res_fire[lane]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (writer_cmd_fire) writer_job_r <= writer_cmd.job;
    if (job_fire) pre_status_r[job_count_r[JOB_W-1:0]] <= i_job.pre_status;
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  // Only an initial value can mark the first step of a formal trace
  /* verilator lint_off PROCASSINIT */
  logic started_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic job_wait_r;
  job_t job_r;

  always_ff @(posedge i_clk) begin
    started_r  <= 1'b1;
    job_wait_r <= i_rst_n && i_job_valid && !job_ready;
    job_r      <= i_job;
  end

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // The queue hands jobs over in ring order, each with the context of its
  // ring index and a tag that repeats the index, holds an offer until it is
  // taken, and offers a job only while a context is free
  m_job_order :
  assume property (@(posedge i_clk) !i_job_valid ||
      ((i_job.index == job_count_r[RING_W-1:0]) && (i_job.job == job_count_r[JOB_W-1:0]) &&
       (i_job.desc.tag[RING_W-1:0] == job_count_r[RING_W-1:0])));

  m_job_held :
  assume property (@(posedge i_clk) !job_wait_r || (i_job_valid && (i_job == job_r)));

  m_job_context :
  assume property (@(posedge i_clk)
      !i_job_valid || (IDX_W'(job_count_r - cmpl_count_r) < IDX_W'(JOBS)));

  // The units answer only commands they have taken
  m_sort_res :
  assume property (@(posedge i_clk) !i_sort_res_valid || (sort_open_r != '0));

  m_writer_res :
  assume property (@(posedge i_clk) !i_writer_res_valid || (writer_open_r != '0));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_rule
    m_code_res :
    assume property (@(posedge i_clk) !i_code_res_valid[lane] || (code_open_r[lane] != '0));
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Completions come for jobs held, one per job, in the order the jobs came
  a_cmpl_for_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(cmpl_valid && (job_count_r == cmpl_count_r)));

  a_cmpl_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(cmpl_valid && ((cmpl.index != cmpl_count_r[RING_W-1:0]) ||
                       (cmpl.tag[RING_W-1:0] != cmpl_count_r[RING_W-1:0]))));

  // A job that came with a failed status completes with it and no output
  a_pre_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(cmpl_valid && (pre_status_r[cmpl_count_r[JOB_W-1:0]] != STATUS_OK) &&
        ((cmpl.status != pre_status_r[cmpl_count_r[JOB_W-1:0]]) || (cmpl.out_len != '0))));

  a_jobs_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      IDX_W'(job_count_r - cmpl_count_r) <= IDX_W'(JOBS));

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------
  logic [IDX_W-1:0] held;

  assign held = IDX_W'(job_count_r - cmpl_count_r);

  h_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (u_dut.head_r == cmpl_count_r[JOB_W-1:0]) && (u_dut.tail_r == job_count_r[JOB_W-1:0]));

  for (genvar entry = 0; entry < JOBS; entry++) begin : g_entry
    logic [JOB_W-1:0] place;
    logic [IDX_W-1:0] number;

    assign place  = JOB_W'(entry) - cmpl_count_r[JOB_W-1:0];
    assign number = cmpl_count_r + IDX_W'(place);

    h_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        u_dut.job_valid_r[entry] == (IDX_W'(place) < held));

    h_fields :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !u_dut.job_valid_r[entry] ||
        ((u_dut.job_index_r[entry] == number[RING_W-1:0]) &&
         (u_dut.job_desc_r[entry].tag[RING_W-1:0] == number[RING_W-1:0])));

    h_status :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !u_dut.job_valid_r[entry] || (pre_status_r[entry] == STATUS_OK) ||
        (u_dut.job_status_r[entry] == pre_status_r[entry]));
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_two_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      cmpl_fire && (cmpl_count_r == IDX_W'(1)) && (cmpl.status == STATUS_OK));

endmodule
