// =============================================================================
// tb_sort.sv
// Sort engine testbench against a client-side memory model
// =============================================================================

module tb_sort;
  import dbs_pkg::*;

  // ---------------------------------------------------------------------------
  // Expected values from the reference model
  // ---------------------------------------------------------------------------
  import "DPI-C" function int tb_sort_prepare(
    int kind,
    int n,
    int k,
    int seed
  );
  import "DPI-C" function int tb_sort_block_byte(int i);
  import "DPI-C" function int tb_sort_l_byte(int i);
  import "DPI-C" function int tb_sort_pass_byte(
    int m,
    int i
  );
  import "DPI-C" function int tb_sort_record_bytes(int m);
  import "DPI-C" function longint tb_sort_primary();
  import "DPI-C" function longint tb_sort_crc();
  import "DPI-C" function longint tb_sort_cycles(
    int n,
    int k
  );

  localparam int KIND_RANDOM = 0;
  localparam int KIND_CONSTANT = 1;
  localparam int KIND_RAMP = 2;
  localparam int KIND_PERIODIC = 3;
  localparam int KIND_TEXT = 4;
  localparam int KIND_EXAMPLE = 5;
  localparam int KIND_BINARY = 6;

  localparam longint unsigned MEM_BASE = 64'h0000_7A00_0000_0000;

  // ---------------------------------------------------------------------------
  // Clock, reset and the engine
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #1 clk = !clk;
  end

  logic                                cmd_valid;
  logic                                cmd_ready;
  sort_cmd_t                           cmd;
  logic                                res_valid;
  logic                                res_ready;
  sort_res_t                           res;
  logic                                stop;
  logic                                idle;

  logic      [LANES-1:0]               rd_req_valid;
  logic      [LANES-1:0]               rd_req_ready;
  rd_req_t   [LANES-1:0]               rd_req;
  logic      [LANES-1:0]               rd_data_valid;
  logic      [LANES-1:0]               rd_data_ready;
  rd_data_t  [LANES-1:0]               rd_data;
  logic      [LANES-1:0]               rd_cancel;
  logic      [LANES-1:0]               rd_busy;
  logic      [LANES-1:0]               wr_cmd_valid;
  logic      [LANES-1:0]               wr_cmd_ready;
  wr_cmd_t   [LANES-1:0]               wr_cmd;
  logic      [LANES-1:0]               wr_data_valid;
  logic      [LANES-1:0]               wr_data_ready;
  wr_data_t  [LANES-1:0]               wr_data;
  logic      [LANES-1:0]               wr_resp_valid;
  logic      [LANES-1:0]               wr_resp_err;
  logic      [LANES-1:0][WR_CNT_W-1:0] wr_inflight;

  dbs_sort_engine u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cmd_valid    (cmd_valid),
      .o_cmd_ready    (cmd_ready),
      .i_cmd          (cmd),
      .o_res_valid    (res_valid),
      .i_res_ready    (res_ready),
      .o_res          (res),
      .i_stop         (stop),
      .o_idle         (idle),
      .o_rd_req_valid (rd_req_valid),
      .i_rd_req_ready (rd_req_ready),
      .o_rd_req       (rd_req),
      .i_rd_data_valid(rd_data_valid),
      .o_rd_data_ready(rd_data_ready),
      .i_rd_data      (rd_data),
      .o_rd_cancel    (rd_cancel),
      .i_rd_busy      (rd_busy),
      .o_wr_cmd_valid (wr_cmd_valid),
      .i_wr_cmd_ready (wr_cmd_ready),
      .o_wr_cmd       (wr_cmd),
      .o_wr_data_valid(wr_data_valid),
      .i_wr_data_ready(wr_data_ready),
      .o_wr_data      (wr_data),
      .i_wr_resp_valid(wr_resp_valid),
      .i_wr_resp_err  (wr_resp_err),
      .i_wr_inflight  (wr_inflight)
  );

  tb_sort_mem #(
      .STREAMS(LANES)
  ) u_mem (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_rd_req_valid (rd_req_valid),
      .o_rd_req_ready (rd_req_ready),
      .i_rd_req       (rd_req),
      .o_rd_data_valid(rd_data_valid),
      .i_rd_data_ready(rd_data_ready),
      .o_rd_data      (rd_data),
      .i_rd_cancel    (rd_cancel),
      .o_rd_busy      (rd_busy),
      .i_wr_cmd_valid (wr_cmd_valid),
      .o_wr_cmd_ready (wr_cmd_ready),
      .i_wr_cmd       (wr_cmd),
      .i_wr_data_valid(wr_data_valid),
      .o_wr_data_ready(wr_data_ready),
      .i_wr_data      (wr_data),
      .o_wr_resp_valid(wr_resp_valid),
      .o_wr_resp_err  (wr_resp_err),
      .o_wr_inflight  (wr_inflight)
  );

  // ---------------------------------------------------------------------------
  // Interface checks
  // ---------------------------------------------------------------------------
  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_valid && !cmd_ready) |=> (cmd_valid && $stable(
      cmd
  )));

  a_idle_means_ready :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> cmd_ready);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_port_check
    a_rd_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rd_req_valid[lane] && !rd_req_ready[lane]) |=> (rd_req_valid[lane] && $stable(
        rd_req[lane]
    )));

    a_wr_cmd_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        (wr_cmd_valid[lane] && !wr_cmd_ready[lane]) |=> (wr_cmd_valid[lane] && $stable(
        wr_cmd[lane]
    )));

    a_wr_data_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        (wr_data_valid[lane] && !wr_data_ready[lane]) |=>
        (wr_data_valid[lane] && $stable(
        wr_data[lane]
    )));

    a_no_read_while_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rd_req_valid[lane] && rd_req_ready[lane]) |-> !rd_busy[lane]);
  end

  // ---------------------------------------------------------------------------
  // Block state shared with the monitors
  // ---------------------------------------------------------------------------
  int              block_n;
  int              block_k;
  longint unsigned src_addr;
  longint unsigned array_a;
  longint unsigned array_b;
  longint unsigned l_buf;
  bit              block_checked;
  int              round;
  int              lane_round     [LANES];
  int              pass_errors;
  int              passes_checked;

  function automatic longint unsigned round_up(longint unsigned value);
    return ((value + 4095) / 4096) * 4096;
  endfunction

  function automatic longint unsigned output_array(int m);
    if (m == 0) return l_buf;
    return (((block_k - 1 - m) % 2) == 0) ? array_a : array_b;
  endfunction

  // Checks the array written by pass m: every byte of [0, n * s(m)) written
  // exactly once, nothing else written, and the bytes equal to the model's.
  function automatic void check_pass(int m);
    longint unsigned base;
    longint unsigned size;
    int              shown;
    base  = output_array(m) - MEM_BASE;
    size  = longint'(block_n) * tb_sort_record_bytes(m);
    shown = 0;
    for (longint unsigned index = 0; index < size; index++) begin
      byte unsigned expected;
      expected = 8'(tb_sort_pass_byte(m, int'(index)));
      if ((u_mem.write_count[base+index] != 8'd1) || (u_mem.mem[base+index] != expected)) begin
        if (shown < 5) begin
          $display("  pass %0d byte %0d: written %0d times, got %02h, expected %02h", m, index,
                   u_mem.write_count[base+index], u_mem.mem[base+index], expected);
        end
        shown++;
      end
      u_mem.write_count[base+index] = 8'd0;
    end
    if (u_mem.bytes_written != size) begin
      $display("  pass %0d wrote %0d bytes, expected %0d", m, u_mem.bytes_written, size);
      shown++;
    end
    u_mem.bytes_written = 0;
    if (shown != 0) pass_errors++;
    passes_checked++;
  endfunction

  // A pass's writes all have responses before the next pass reads, so the
  // first read request of a new round closes the pass before it.
  always @(posedge clk) begin
    if (rst_n && block_checked) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (rd_req_valid[lane] && rd_req_ready[lane]) begin
          lane_round[lane]++;
          if (lane_round[lane] > round) begin
            if (round >= 2) check_pass(block_k - round + 1);
            round = lane_round[lane];
          end
        end
      end
    end
  end

  // Lane probes for the monitors and the time-out report
  logic [LANES-1:0]      probe_room;
  logic [LANES-1:0]      probe_fifo_empty;
  logic [LANES-1:0][2:0] probe_state;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_probe
    assign probe_room[lane]       = u_dut.g_lane[lane].u_scatter_lane.room_r;
    assign probe_fifo_empty[lane] = u_dut.g_lane[lane].u_scatter_lane.fifo_empty;
    assign probe_state[lane]      = u_dut.g_lane[lane].u_scatter_lane.state_r;
  end

  // Cycles in which a lane holds records back because its flush FIFO is
  // nearly full
  longint fifo_full_cycles;

  always @(posedge clk) begin
    if (rst_n && (probe_room != '1)) fifo_full_cycles++;
  end

  // ---------------------------------------------------------------------------
  // Reads open at a stop
  // ---------------------------------------------------------------------------
  // A read still open eight cycles into a stop must be cancelled, not run to
  // its last beat. Zero-length reads return no beat, so they never count.
  localparam int STOP_GRACE = 8;

  bit     [LANES-1:0] read_open;
  longint             stop_cycles;
  int                 uncancelled;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_open   = '0;
      stop_cycles = 0;
      uncancelled = 0;
    end else begin
      stop_cycles = stop ? stop_cycles + 1 : 0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (rd_req_valid[lane] && rd_req_ready[lane]) read_open[lane] = 1'b1;
        if (rd_cancel[lane]) read_open[lane] = 1'b0;
        if (rd_data_valid[lane] && rd_data_ready[lane] && rd_data[lane].last) begin
          if (read_open[lane] && (stop_cycles > STOP_GRACE)) begin
            $display("  lane %0d: read ran to its last beat %0d cycles into a stop", lane,
                     stop_cycles);
            uncancelled++;
          end
          read_open[lane] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block runner
  // ---------------------------------------------------------------------------
  int    passed;
  int    failed;
  string run_name;

  task automatic report(string name, bit ok, string detail);
    if (ok) begin
      passed++;
      $display("pass  %-40s %s", name, detail);
    end else begin
      failed++;
      $display("FAIL  %-40s %s", name, detail);
    end
    $fflush();
  endtask

  task automatic setup_memory(int n, int k, int src_offset);
    longint unsigned size;
    longint unsigned max_record;
    max_record        = longint'(n) * longint'(tb_sort_record_bytes(k - 1));
    src_addr          = MEM_BASE + 4096 + longint'(src_offset);
    array_a           = MEM_BASE + round_up(4096 + longint'(src_offset) + longint'(n) + 64);
    array_b           = array_a + round_up(max_record);
    l_buf             = array_b + round_up(max_record);
    size              = l_buf + round_up(longint'(n)) + 4096 - MEM_BASE;
    u_mem.base        = MEM_BASE;
    u_mem.mem         = new[int'(size)];
    u_mem.write_count = new[int'(size)];
    for (longint unsigned index = 0; index < size; index++) begin
      u_mem.mem[index] = 8'hA5;
    end
    for (int index = 0; index < n; index++) begin
      u_mem.mem[src_addr-MEM_BASE+index] = 8'(tb_sort_block_byte(index));
    end
    block_n = n;
    block_k = k;
    round   = 0;
    foreach (lane_round[lane]) lane_round[lane] = 0;
    u_mem.bytes_written = 0;
    pass_errors = 0;
    passes_checked = 0;
  endtask

  task automatic issue_command(int n, int k, output longint start_time);
    cmd         <= '0;
    cmd.src     <= ADDR_W'(src_addr);
    cmd.n       <= BLK_W'(n);
    cmd.order   <= ORDER_W'(k);
    cmd.array_a <= ADDR_W'(array_a);
    cmd.array_b <= ADDR_W'(array_b);
    cmd.l_buf   <= ADDR_W'(l_buf);
    cmd.job     <= JOB_W'(n % 4);
    cmd_valid   <= 1'b1;
    forever begin
      @(posedge clk);
      if (cmd_ready) break;
    end
    start_time = $time;
    cmd_valid <= 1'b0;
  endtask

  // A block that overruns its time bound ends the run, because the engine
  // would not take another block.
  task automatic watchdog(string what, longint limit);
    $display("FAIL  watchdog: %s within %0d cycles", what, limit);
    failed++;
    $display("%s: %0d passed, %0d failed", run_name, passed, failed);
    $finish;
  endtask

  task automatic await_result(longint limit, output longint finish_time, output sort_res_t result);
    longint waited;
    waited = 0;
    forever begin
      @(posedge clk);
      if (res_valid && res_ready) break;
      waited++;
      if (waited > limit) begin
        $display("FAIL  block took more than %0d cycles in controller state %0d", limit,
                 u_dut.u_ctrl.state_r);
        for (int lane = 0; lane < LANES; lane++) begin
          $display("  lane %0d state %0d fifo empty %0d read busy %0d", lane, probe_state[lane],
                   probe_fifo_empty[lane], rd_busy[lane]);
        end
        failed++;
        $display("%s: %0d passed, %0d failed", run_name, passed, failed);
        $finish;
      end
    end
    finish_time = $time;
    result      = res;
  endtask

  // Runs one block and checks L, the primary index, the CRC, every pass's
  // output array and, when asked, the transform time against T(n, k).
  task automatic run_block(string name, int kind, int n, int k, int seed, int src_offset,
                           bit check_time, output longint cycles);
    int        agree;
    longint    start_time;
    longint    finish_time;
    sort_res_t result;
    int        l_errors;
    longint    expected_cycles;
    string     detail;
    bit        ok;

    agree = tb_sort_prepare(kind, n, k, seed);
    if (agree < 0) begin
      report(name, 1'b0, "model rejected the block");
      cycles = 0;
      return;
    end
    setup_memory(n, k, src_offset);
    fifo_full_cycles = 0;
    block_checked = 1'b1;
    issue_command(n, k, start_time);
    await_result(4 * tb_sort_cycles(n, k) + 100000, finish_time, result);
    check_pass(0);
    block_checked = 1'b0;

    l_errors = 0;
    for (int index = 0; index < n; index++) begin
      if (u_mem.mem[l_buf-MEM_BASE+index] != 8'(tb_sort_l_byte(index))) begin
        if (l_errors < 5) begin
          $display("  L[%0d] = %02h, expected %02h", index, u_mem.mem[l_buf-MEM_BASE+index],
                   tb_sort_l_byte(index));
        end
        l_errors++;
      end
    end

    cycles = (finish_time - start_time) / 2;
    expected_cycles = tb_sort_cycles(n, k);
    ok              = (agree == 0) && (l_errors == 0) && (pass_errors == 0) &&
        (passes_checked == k) && !result.stopped && (u_mem.errors == 0) &&
        (longint'(result.primary) == tb_sort_primary()) &&
        (longint'(result.crc) == tb_sort_crc()) && (longint'(result.cycles) == cycles) &&
        (cycles >= expected_cycles);
    if (check_time && (cycles != expected_cycles)) ok = 1'b0;
    detail = $sformatf(
        "n=%0d k=%0d cycles=%0d T=%0d primary=%0d/%0d crc=%08h/%08h",
        n,
        k,
        cycles,
        expected_cycles,
        result.primary,
        tb_sort_primary(),
        result.crc,
        tb_sort_crc()
    );
    if (fifo_full_cycles != 0) detail = {detail, $sformatf(" fifo-full %0d", fifo_full_cycles)};
    if (agree != 0) detail = {detail, " model passes disagree with the comparison sort"};
    if (l_errors != 0) detail = {detail, $sformatf(" L errors %0d", l_errors)};
    if (pass_errors != 0) detail = {detail, $sformatf(" pass errors %0d", pass_errors)};
    if (passes_checked != k) detail = {detail, $sformatf(" passes seen %0d", passes_checked)};
    if (u_mem.errors != 0) detail = {detail, $sformatf(" memory errors %0d", u_mem.errors)};
    report(name, ok, detail);
    u_mem.errors = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Stop in the middle of a block, then a clean block
  // ---------------------------------------------------------------------------
  task automatic run_stop(string name, int n, int k, int stop_round, int delay);
    longint    start_time;
    longint    finish_time;
    sort_res_t result;
    longint    cycles;
    bit        ok;

    longint    limit;
    longint    waited;
    int        uncancelled_before;

    void'(tb_sort_prepare(KIND_RANDOM, n, k, 77));
    setup_memory(n, k, 3);
    limit = 4 * tb_sort_cycles(n, k) + 100000;
    uncancelled_before = uncancelled;
    block_checked = 1'b1;
    issue_command(n, k, start_time);
    waited = 0;
    while (round < stop_round) begin
      @(posedge clk);
      waited++;
      if (waited > limit) watchdog($sformatf("round %0d not reached", stop_round), limit);
    end
    repeat (delay) @(posedge clk);
    stop <= 1'b1;
    await_result(limit, finish_time, result);
    stop <= 1'b0;
    block_checked = 1'b0;
    u_mem.bytes_written = 0;
    @(posedge clk);
    ok = result.stopped && !idle && (uncancelled == uncancelled_before);
    waited = 0;
    while (!idle) begin
      @(posedge clk);
      waited++;
      if (waited > limit) watchdog("engine not idle after a stop", limit);
    end
    report(name, ok, $sformatf(
           "stopped=%0d after %0d cycles in round %0d, %0d reads not cancelled",
           result.stopped,
           (finish_time - start_time) / 2,
           round,
           uncancelled - uncancelled_before
           ));
    run_block({name, " then clean block"}, KIND_TEXT, n, k, 5, 0, 1'b0, cycles);
  endtask

  // ---------------------------------------------------------------------------
  // Transform time across data kinds at one n and k
  // ---------------------------------------------------------------------------
  task automatic run_timing(int n, int k);
    int     kinds     [5] = '{KIND_RANDOM, KIND_CONSTANT, KIND_RAMP, KIND_PERIODIC, KIND_TEXT};
    string  kind_names[5] = '{"random", "constant", "ramp", "periodic", "text"};
    longint cycles;
    longint low;
    longint high;
    low  = 64'h7FFF_FFFF_FFFF_FFFF;
    high = 0;
    foreach (kinds[index]) begin
      run_block($sformatf("time n=%0d k=%0d %s", n, k, kind_names[index]), kinds[index], n, k,
                index + 1, 0, (k <= 4), cycles);
      $display("  cycles per block %0d, %0.3f cycles per byte", cycles, real'(cycles) / real'(n));
      if (cycles < low) low = cycles;
      if (cycles > high) high = cycles;
    end
    report($sformatf("time spread n=%0d k=%0d", n, k), (high - low) * 50 <= low, $sformatf(
           "min %0d max %0d spread %0.3f%%", low, high, 100.0 * real'(high - low) / real'(low)));
  endtask

  // ---------------------------------------------------------------------------
  // Test groups
  // ---------------------------------------------------------------------------
  task automatic group_small(int first_order, int last_order);
    longint cycles;
    for (int k = first_order; k <= last_order; k++) begin
      for (int n = 1; n <= 40; n++) begin
        run_block($sformatf("small n=%0d k=%0d", n, k), (n % 3 == 0) ? KIND_BINARY : KIND_RANDOM, n,
                  k, n * 16 + k, (n * 7 + k) % 64, 1'b0, cycles);
      end
    end
  endtask

  task automatic group_example();
    longint cycles;
    int     l_ok;
    string  expected;
    expected = "bbbababaaa";
    run_block("example ababbabaab k=2", KIND_EXAMPLE, 10, 2, 1, 0, 1'b0, cycles);
    l_ok = 1;
    for (int index = 0; index < 10; index++) begin
      if (u_mem.mem[l_buf-MEM_BASE+index] != expected[index]) l_ok = 0;
    end
    report("example L = bbbababaaa, primary 4", (l_ok == 1) && (res.primary == 4), $sformatf(
           "primary %0d", res.primary));
  endtask

  task automatic group_medium();
    longint cycles;
    int     orders [3] = '{1, 4, 8};
    foreach (orders[index]) begin
      int k;
      k = orders[index];
      run_block($sformatf("random 1KiB k=%0d", k), KIND_RANDOM, 1024, k, 11 + k, 0, 1'b0, cycles);
      run_block($sformatf("periodic 1KiB k=%0d", k), KIND_PERIODIC, 1024, k, 12 + k, 5, 1'b0,
                cycles);
      run_block($sformatf("random 64KiB k=%0d", k), KIND_RANDOM, 65536, k, 13 + k, 0, 1'b0, cycles);
      run_block($sformatf("periodic 64KiB k=%0d", k), KIND_PERIODIC, 65536, k, 14 + k, 17, 1'b0,
                cycles);
    end

    // Each lane writes every line of L as one-byte bursts
    run_block("ramp 1KiB k=1", KIND_RAMP, 1024, 1, 15, 0, 1'b1, cycles);
  endtask

  task automatic group_shapes();
    longint cycles;
    run_block("constant 4099 k=3", KIND_CONSTANT, 4099, 3, 21, 1, 1'b0, cycles);
    run_block("ramp 65536 k=2", KIND_RAMP, 65536, 2, 22, 0, 1'b0, cycles);
    run_block("ramp 5000 k=5", KIND_RAMP, 5000, 5, 23, 31, 1'b0, cycles);
    run_block("text 1000 k=6 unaligned", KIND_TEXT, 1000, 6, 24, 13, 1'b0, cycles);
    run_block("binary 3001 k=7 unaligned", KIND_BINARY, 3001, 7, 25, 511, 1'b0, cycles);
    run_block("random 2053 k=8 unaligned", KIND_RANDOM, 2053, 8, 26, 33, 1'b0, cycles);
    run_block("random 511 k=4 unaligned", KIND_RANDOM, 511, 4, 27, 479, 1'b0, cycles);
    run_block("periodic 16383 k=2", KIND_PERIODIC, 16383, 2, 28, 2, 1'b0, cycles);

    // Memory slower than the padding assumes, so the flush FIFOs fill
    u_mem.stall_percent = 60;
    u_mem.latency       = 400;
    run_block("ramp 65536 k=4 slow memory", KIND_RAMP, 65536, 4, 29, 0, 1'b0, cycles);
    run_block("random 8192 k=8 slow memory", KIND_RANDOM, 8192, 8, 30, 7, 1'b0, cycles);
    u_mem.stall_percent = 10;
    u_mem.latency       = 200;
  endtask

  // Rounds count read requests: 1 is the pre-read, 2 the key former's pass.
  task automatic group_stop();
    run_stop("stop in pass records", 8192, 3, 3, 400);
    run_stop("stop in pass sweep", 8192, 3, 3, 2400);
    run_stop("stop in pass drain", 65536, 2, 3, 16700);
    run_stop("stop in pre-read", 4096, 2, 1, 30);
    run_stop("stop in histogram", 4096, 2, 1, 800);
    run_stop("stop in key former pass", 4096, 4, 2, 300);
  endtask

  task automatic group_timing();
    u_mem.stall_percent = 0;
    run_timing(65536, 1);
    run_timing(65536, 4);
    run_timing(65536, 8);
  endtask

  // Short blocks with their exact transform time and a stop with reads open,
  // for runs that need a quick answer
  task automatic group_quick();
    longint cycles;
    group_example();
    run_block("quick n=40 k=1", KIND_RANDOM, 40, 1, 51, 3, 1'b1, cycles);
    run_block("quick n=37 k=2", KIND_BINARY, 37, 2, 52, 9, 1'b1, cycles);
    run_block("quick n=1000 k=4", KIND_TEXT, 1000, 4, 53, 13, 1'b1, cycles);
    run_stop("quick stop in key former read", 16384, 2, 2, 20);
  endtask

  task automatic group_perf();
    longint cycles;
    u_mem.stall_percent = 0;
    run_block("1MiB random k=4", KIND_RANDOM, 1 << 20, 4, 41, 0, 1'b1, cycles);
    $display("  %0.3f cycles per byte against the 1.5 target", real'(cycles) / real'(1 << 20));
    run_block("1MiB ramp k=4", KIND_RAMP, 1 << 20, 4, 42, 0, 1'b1, cycles);
    $display("  %0.3f cycles per byte against the 1.5 target", real'(cycles) / real'(1 << 20));
    run_block("1MiB random k=8", KIND_RANDOM, 1 << 20, 8, 44, 0, 1'b0, cycles);
    $display("  %0.3f cycles per byte, %0.2f%% over T(n, k)", real'(cycles) / real'(1 << 20),
             100.0 * real'(cycles - tb_sort_cycles(1 << 20, 8)) / real'(tb_sort_cycles(1 << 20, 8
             )));
    run_block("16MiB random k=2", KIND_RANDOM, 1 << 24, 2, 43, 0, 1'b1, cycles);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int group;
    int latency;
    int stall;
    int seed;

    if (!$value$plusargs("group=%d", group)) group = 0;
    if (!$value$plusargs("latency=%d", latency)) latency = 200;
    if (!$value$plusargs("stall=%d", stall)) stall = 10;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    run_name            = $sformatf("sort_g%0d", group);

    cmd_valid           = 1'b0;
    cmd                 = '0;
    res_ready           = 1'b1;
    stop                = 1'b0;
    block_checked       = 1'b0;
    passed              = 0;
    failed              = 0;
    u_mem.latency       = latency;
    u_mem.stall_percent = stall;
    u_mem.reseed(seed);
    u_mem.errors = 0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    begin
      int clear_cycles;
      clear_cycles = 0;
      while (!idle) begin
        if (cmd_ready) clear_cycles = -100000;
        @(posedge clk);
        clear_cycles++;
      end
      report("clear sweep after reset", (clear_cycles >= BUCKETS) && (clear_cycles < 2 * BUCKETS),
             $sformatf("idle after %0d cycles", clear_cycles));
    end

    case (group)
      0: begin
        group_example();
        group_small(1, 2);
      end
      1, 2, 3, 4, 5, 6: group_small(group + 2, group + 2);
      7: group_medium();
      8: group_shapes();
      9: group_stop();
      10: group_timing();
      11: group_perf();
      12: group_quick();
      default: report("group", 1'b0, "unknown group");
    endcase

    $display("%s: %0d passed, %0d failed", run_name, passed, failed);
    $finish;
  end

endmodule
