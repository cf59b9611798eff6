// =============================================================================
// dbs_scatter_lane_formal.sv
// Formal harness of one scatter lane pass
// =============================================================================

module dbs_scatter_lane_formal
  import dbs_pkg::*;
#(
    parameter  int STALLS    = 1,
    parameter  int REC_BYTES = MAX_ORDER + 1,
    localparam int REC_W     = REC_BYTES * SYM_W,
    localparam int OFFSET_W  = BLK_W + 3
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic [         2:0]            i_pass,
    input logic [     LANES:0][BLK_W-1:0] i_quarter_start,
    input logic [   BLK_W-1:0]            i_quarter_count,
    input logic [   BLK_W-1:0]            i_mark_slot,
    input logic [   JOB_W-1:0]            i_job,
    input logic                           i_start,
    input logic                           i_run,
    input logic                           i_table_valid,
    input logic [   SYM_W-1:0]            i_table_bucket,
    input logic [   BLK_W-1:0]            i_table_start,
    input logic [   BLK_W-1:0]            i_table_limit,
    input logic                           i_key_valid,
    input logic [   REC_W-1:0]            i_key_rec,
    input logic                           i_key_mark,
    input logic                           i_wr_cmd_ready,
    input logic                           i_wr_data_ready,
    input logic                           i_wr_resp_valid,
    input logic                           i_wr_resp_err,
    input logic [OFFSET_W-1:0]            i_watch_byte
);

  localparam int OPEN_W = WR_CNT_W;
  localparam int BUCKET_W = $clog2(BUCKETS);

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  quiet;
  logic     [ LANES-1:0] hist_valid;
  logic     [ SYM_W-1:0] hist_bin;
  logic                  mark_valid;
  logic     [ BLK_W-1:0] mark_slot;
  logic                  rd_req_valid;
  rd_req_t               rd_req;
  logic                  rd_data_ready;
  logic                  rd_cancel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  done;
  logic                  key_ready;
  logic                  wr_cmd_valid;
  wr_cmd_t               wr_cmd;
  logic                  wr_data_valid;
  wr_data_t              wr_data;
  logic     [OPEN_W-1:0] open_r;

  // Only key passes are run, so the record reader stays idle
  dbs_scatter_lane #(
      .LANE     (0),
      .REC_BYTES(REC_BYTES)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_pass         (i_pass),
      .i_key_pass     (1'b1),
      .i_in_base      ('0),
      .i_out_base     ('0),
      .i_quarter_start(i_quarter_start),
      .i_quarter_count(i_quarter_count),
      .i_mark_slot    (i_mark_slot),
      .i_job          (i_job),
      .i_start        (i_start),
      .i_run          (i_run),
      .i_stop         (1'b0),
      .o_done         (done),
      .o_quiet        (quiet),
      .i_table_valid  (i_table_valid),
      .i_table_bucket (i_table_bucket),
      .i_table_start  (i_table_start),
      .i_table_limit  (i_table_limit),
      .i_key_valid    (i_key_valid),
      .o_key_ready    (key_ready),
      .i_key_rec      (i_key_rec),
      .i_key_mark     (i_key_mark),
      .o_hist_valid   (hist_valid),
      .o_hist_bin     (hist_bin),
      .o_mark_valid   (mark_valid),
      .o_mark_slot    (mark_slot),
      .o_rd_req_valid (rd_req_valid),
      .i_rd_req_ready (1'b0),
      .o_rd_req       (rd_req),
      .i_rd_data_valid(1'b0),
      .o_rd_data_ready(rd_data_ready),
      .i_rd_data      ('0),
      .o_rd_cancel    (rd_cancel),
      .i_rd_busy      (1'b0),
      .o_wr_cmd_valid (wr_cmd_valid),
      .i_wr_cmd_ready (i_wr_cmd_ready),
      .o_wr_cmd       (wr_cmd),
      .o_wr_data_valid(wr_data_valid),
      .i_wr_data_ready(i_wr_data_ready),
      .o_wr_data      (wr_data),
      .i_wr_resp_valid(i_wr_resp_valid),
      .i_wr_resp_err  (i_wr_resp_err),
      .i_wr_inflight  (open_r)
  );

  // ---------------------------------------------------------------------------
  // Pass set-up and bucket table
  // ---------------------------------------------------------------------------

  // Only an initial value can mark the first step of a formal trace
  /* verilator lint_off PROCASSINIT */
  logic                           started_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic                           after_reset_r;
  logic                           passed_r;
  logic                           running_r;
  logic [ BUCKETS-1:0]            set_r;
  logic [ BUCKETS-1:0][BLK_W-1:0] start_r;
  logic [ BUCKETS-1:0][BLK_W-1:0] limit_r;
  logic [ BUCKETS-1:0][BLK_W-1:0] taken_r;
  logic [         2:0]            pass_r;
  logic [     LANES:0][BLK_W-1:0] quarter_start_r;
  logic [   BLK_W-1:0]            quarter_count_r;
  logic [OFFSET_W-1:0]            watch_byte_r;
  logic                           key_wait_r;
  logic [   REC_W-1:0]            key_rec_r;
  logic                           key_mark_r;
  logic                           marked_r;

  logic [         1:0]            log_out;
  logic [   SYM_W-1:0]            digit;
  logic                           take;

  assign log_out = (pass_r >= 3'd4) ? 2'd3 : (pass_r >= 3'd2) ? 2'd2 : (pass_r == 3'd1) ? 2'd1 : 2'd0;
  assign digit = i_key_rec[(int'(i_pass)+1)*SYM_W+:SYM_W];
  assign take = i_key_valid && key_ready;

  always_ff @(posedge i_clk) begin
    started_r       <= 1'b1;
    after_reset_r   <= !i_rst_n;
    pass_r          <= i_pass;
    quarter_start_r <= i_quarter_start;
    quarter_count_r <= i_quarter_count;
    watch_byte_r    <= i_watch_byte;
    key_wait_r      <= i_rst_n && i_key_valid && !key_ready;
    key_rec_r       <= i_key_rec;
    key_mark_r      <= i_key_mark;
    if (!i_rst_n) begin
      passed_r  <= 1'b0;
      running_r <= 1'b0;
      set_r     <= '0;
      taken_r   <= '0;
      marked_r  <= 1'b0;
    end else begin
      if (i_start) passed_r <= 1'b1;
      if (i_run) running_r <= 1'b1;
      if (i_table_valid) begin
        set_r[i_table_bucket[BUCKET_W-1:0]]   <= 1'b1;
        start_r[i_table_bucket[BUCKET_W-1:0]] <= i_table_start;
        limit_r[i_table_bucket[BUCKET_W-1:0]] <= i_table_limit;
      end
      if (take) begin
        taken_r[digit[BUCKET_W-1:0]] <= taken_r[digit[BUCKET_W-1:0]] + 1'b1;
        if (i_key_mark) marked_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // One pass per trace, with its settings held from reset. The output array
  // starts at address zero, as the base is only added to the line address.
  m_settings :
  assume property (@(posedge i_clk) after_reset_r ||
      ((i_pass == pass_r) && (i_quarter_start == quarter_start_r) &&
       (i_quarter_count == quarter_count_r) && (i_watch_byte == watch_byte_r)));

  m_one_start :
  assume property (@(posedge i_clk) !(i_start && (passed_r || !i_rst_n)));

  // The sort controller fills the table after the start and before the run,
  // which then stays on. Every bucket lies inside the block, the buckets
  // follow one another, and their sizes add up to the lane's records.
  m_table_window :
  assume property (@(posedge i_clk) !i_table_valid ||
      (passed_r && !running_r && !i_run && (i_table_bucket < SYM_W'(BUCKETS)) &&
       (i_table_start <= i_table_limit) && (i_table_limit <= i_quarter_start[LANES])));

  m_run_after_table :
  assume property (@(posedge i_clk) !i_run || (passed_r && (set_r == '1)));

  m_run_held :
  assume property (@(posedge i_clk) !running_r || i_run);

  logic [BLK_W+1:0] size_sum;

  always_comb begin
    size_sum = '0;
    for (int bucket = 0; bucket < BUCKETS; bucket++) begin
      size_sum = size_sum + (BLK_W + 2)'(limit_r[bucket] - start_r[bucket]);
    end
  end

  for (genvar bucket = 0; bucket + 1 < BUCKETS; bucket++) begin : g_order
    m_bucket_order :
    assume property (@(posedge i_clk) !i_run || (limit_r[bucket] <= start_r[bucket+1]));
  end

  m_bucket_sizes :
  assume property (@(posedge i_clk) !i_run || (size_sum == (BLK_W + 2)'(quarter_count_r)));

  // Records hold while offered, carry a digit of the reduced range, fill no
  // bucket past its size, and at most one carries the primary mark
  m_key_held :
  assume property (@(posedge i_clk) !key_wait_r ||
      (i_key_valid && (i_key_rec == key_rec_r) && (i_key_mark == key_mark_r)));

  m_digit_range :
  assume property (@(posedge i_clk) !i_key_valid || (digit < SYM_W'(BUCKETS)));

  m_bucket_room :
  assume property (@(posedge i_clk) !take ||
      (taken_r[digit[BUCKET_W-1:0]] < (limit_r[digit[BUCKET_W-1:0]] - start_r[digit[BUCKET_W-1:0]])));

  m_one_mark :
  assume property (@(posedge i_clk) !(i_key_valid && i_key_mark && marked_r));

  // The memory master answers only commands it has taken
  logic cmd_fire;
  logic data_fire;

  assign cmd_fire  = wr_cmd_valid && i_wr_cmd_ready;
  assign data_fire = wr_data_valid && i_wr_data_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else begin
      open_r <= open_r + OPEN_W'(cmd_fire) - OPEN_W'(i_wr_resp_valid);
    end
  end

  m_resp_owed :
  assume property (@(posedge i_clk) !i_wr_resp_valid || (open_r != '0));

  // Without stalls the key former offers a record in every cycle and the
  // write port takes every command and beat at once
  if (STALLS == 0) begin : g_no_stalls
    m_no_stalls :
    assume property (@(posedge i_clk) i_key_valid && i_wr_cmd_ready && i_wr_data_ready);
  end

  // ---------------------------------------------------------------------------
  // Watched byte
  // ---------------------------------------------------------------------------

  // Every byte of the output array can be the watched one. Each data beat
  // lies at the address of its command plus one beat per beat before it.
  logic [  ADDR_W-1:0] burst_addr_r;
  logic [         1:0] burst_beat_r;
  logic [         1:0] burst_last_r;
  logic [  ADDR_W-1:0] beat_offset;
  logic [OFFSET_W-1:0] watch_slot;
  logic                watch_inside;
  logic                watch_hit;
  logic [         1:0] watch_count_r;

  assign beat_offset = burst_addr_r + ADDR_W'({burst_beat_r, BEAT_SHIFT'(0)});
  assign watch_hit   = data_fire &&
      (beat_offset[ADDR_W-1:BEAT_SHIFT] == (ADDR_W - BEAT_SHIFT)'(watch_byte_r >> BEAT_SHIFT)) &&
      wr_data.strb[watch_byte_r[BEAT_SHIFT-1:0]];

  // The slot is kept at full width, so that a byte past the array does not
  // alias to a slot inside it
  assign watch_slot = watch_byte_r >> log_out;

  always_comb begin
    watch_inside = 1'b0;
    for (int bucket = 0; bucket < BUCKETS; bucket++) begin
      if ((watch_slot >= OFFSET_W'(start_r[bucket])) &&
          (watch_slot < OFFSET_W'(limit_r[bucket]))) begin
        watch_inside = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_beat_r  <= '0;
      watch_count_r <= '0;
    end else begin
      if (cmd_fire) begin
        burst_addr_r <= wr_cmd.addr;
        burst_beat_r <= '0;
        burst_last_r <= wr_cmd.beats_m1;
      end else if (data_fire) begin
        burst_beat_r <= burst_beat_r + 1'b1;
      end
      if (watch_hit && (watch_count_r != 2'd3)) watch_count_r <= watch_count_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // No byte outside the lane's buckets is written, and no byte twice
  a_write_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(watch_hit && !watch_inside));

  a_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(watch_hit && (watch_count_r != '0)));

  // At the end of the pass every byte of the buckets has been written
  a_write_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(done && (watch_count_r != 2'(watch_inside))));

  // Each pointer read for a record lies inside the record's bucket
  a_ptr_in_bucket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(u_dut.s2_valid_r && ((u_dut.s2_entry.ptr < start_r[u_dut.s2_digit_r[BUCKET_W-1:0]]) ||
                             (u_dut.s2_entry.ptr >= limit_r[u_dut.s2_digit_r[BUCKET_W-1:0]]))));

  // Bursts carry their beats whole
  a_beats_per_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(data_fire && (wr_data.last != (burst_beat_r == burst_last_r))));

  // ---------------------------------------------------------------------------
  // Induction helpers of the pointer table
  // ---------------------------------------------------------------------------

  // Records of each bucket that have taken their slot, and those still in
  // the first two stages
  logic [BUCKETS-1:0][BLK_W-1:0] placed_r;
  logic [BUCKETS-1:0][BLK_W-1:0] staged;
  logic [BUCKETS-1:0][BLK_W-1:0] table_ptr;
  logic [  SYM_W-1:0]            s1_digit;

  assign s1_digit = u_dut.s1_rec_r[(int'(u_dut.pass_r)+1)*SYM_W+:SYM_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      placed_r <= '0;
    end else if (u_dut.s2_valid_r) begin
      placed_r[u_dut.s2_digit_r[BUCKET_W-1:0]] <= placed_r[u_dut.s2_digit_r[BUCKET_W-1:0]] + 1'b1;
    end
  end

  always_comb begin
    for (int bucket = 0; bucket < BUCKETS; bucket++) begin
      staged[bucket] = BLK_W'(u_dut.s1_valid_r && (s1_digit[BUCKET_W-1:0] == BUCKET_W'(bucket))) +
                       BLK_W'(u_dut.s2_valid_r && (u_dut.s2_digit_r[BUCKET_W-1:0] == BUCKET_W'(bucket)));
      table_ptr[bucket] = BLK_W'(u_dut.u_ptr_ram.g_array.mem_r[bucket]);
    end
  end

  for (genvar bucket = 0; bucket < BUCKETS; bucket++) begin : g_table
    h_table_ptr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !set_r[bucket] || (table_ptr[bucket] == start_r[bucket] + placed_r[bucket]));

    h_table_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !set_r[bucket] || ((start_r[bucket] <= limit_r[bucket]) &&
                           (limit_r[bucket] <= quarter_start_r[LANES])));

    h_staged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        taken_r[bucket] == placed_r[bucket] + staged[bucket]);

    h_bucket_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !running_r || (taken_r[bucket] <= (limit_r[bucket] - start_r[bucket])));
  end

  // The lane holds the pass it was started with, and nothing moves before
  h_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      passed_r ? (u_dut.key_pass_r && (u_dut.pass_r == pass_r) &&
                  (u_dut.rec_total_r == quarter_count_r) && (u_dut.rec_count_r <= quarter_count_r))
               : ((u_dut.state_r == 3'd0) && !running_r && (taken_r == '0)));

  // The table output and the forwarded entry both hold the next free slot
  h_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(u_dut.s2_valid_r && !(u_dut.s3_valid_r && (u_dut.s3_digit_r == u_dut.s2_digit_r))) ||
      (u_dut.ptr_rd_data.ptr == table_ptr[u_dut.s2_digit_r[BUCKET_W-1:0]]));

  h_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !u_dut.s3_valid_r || ((u_dut.s3_written_r.ptr == table_ptr[u_dut.s3_digit_r[BUCKET_W-1:0]]) &&
                            (u_dut.s3_digit_r < SYM_W'(BUCKETS))));

  // Every record takes the next free slot of its bucket, so the slots of a
  // bucket are given out once each and in order
  a_slot_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !u_dut.s2_valid_r || (u_dut.s2_entry.ptr == start_r[u_dut.s2_digit_r[BUCKET_W-1:0]] +
                                                  placed_r[u_dut.s2_digit_r[BUCKET_W-1:0]]));

  // Once the lane has taken all its records, every slot of every bucket has one
  logic             records_placed;
  logic [BLK_W+1:0] taken_sum;

  always_comb begin
    records_placed = running_r && (u_dut.rec_count_r == quarter_count_r) &&
                     !u_dut.s1_valid_r && !u_dut.s2_valid_r;
    taken_sum = '0;
    for (int bucket = 0; bucket < BUCKETS; bucket++) begin
      taken_sum = taken_sum + (BLK_W + 2)'(taken_r[bucket]);
    end
  end

  h_taken_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taken_sum == (BLK_W + 2)'(u_dut.rec_count_r));

  for (genvar bucket = 0; bucket < BUCKETS; bucket++) begin : g_filled
    a_bucket_filled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !records_placed || (placed_r[bucket] == (limit_r[bucket] - start_r[bucket])));
  end

  h_before_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      running_r || ((placed_r == '0) && (taken_r == '0)));

  h_digits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!u_dut.s1_valid_r || (s1_digit < SYM_W'(BUCKETS))) &&
      (!u_dut.s2_valid_r || (u_dut.s2_digit_r < SYM_W'(BUCKETS))) &&
      (!(u_dut.s1_valid_r || u_dut.s2_valid_r || u_dut.s3_valid_r) || running_r));

endmodule
