// =============================================================================
// tb_load_tests.svh
// Short blocks sorted against a large block's writes
// =============================================================================

// -----------------------------------------------------------------------------
// Write bursts in flight and sort starts of instance 0
// -----------------------------------------------------------------------------
localparam int LOAD_WRITE_BURSTS = 64;
localparam int LOAD_T_HIST = 1024;

typedef struct {
  longint unsigned src;
  int unsigned     n;
  int              order;
  bit              is_large;
  bit              timed;
  int              job_index;
  int unsigned     tag;
  longint unsigned start;
  longint unsigned cycles;
  longint unsigned copy_first;
  longint unsigned copy_last;
  int              aim_error;
} load_block_t;

bit              load_armed = 1'b0;
load_block_t     load_blocks       [$];
int              load_started;
int              load_read;
longint unsigned load_origin;
byte unsigned    load_other        [$];
byte unsigned    load_total        [$];
int              load_sort_open;
int              load_other_open;
int              load_copy_slot;
longint unsigned load_copy_first;
longint unsigned load_copy_last;
longint unsigned load_copy_reads;

function automatic bit load_hits(input longint unsigned addr, input int beats,
                                 input load_block_t block);
  return addr < block.src + 64'(block.n) && addr + 32 * longint'(beats) > block.src;
endfunction

// Every cycle is logged from arming on, so that the window of a sort can be
// cut out once its SORT_CYCLES is known
/* verilator lint_off BLKSEQ */
always @(posedge clk) begin
  int slot;
  if (rst_n[0] && load_armed) begin
    if (load_other.size() == 0) load_origin = cycle;

    if (m_awvalid[0] && m_awready[0]) begin
      if (int'(m_awid[0]) <= 3) load_sort_open++;
      else load_other_open++;
    end
    if (m_bvalid[0] && m_bready[0]) begin
      if (int'(m_bid[0]) <= 3) load_sort_open--;
      else load_other_open--;
    end

    if (m_arvalid[0] && m_arready[0]) begin
      if (int'(m_arid[0]) <= 3 && load_started < load_blocks.size()) begin
        if (load_hits(64'(m_araddr[0]), int'(m_arlen[0]) + 1, load_blocks[load_started])) begin
          load_blocks[load_started].start = cycle;
          load_started++;
        end
      end
      if (int'(m_arid[0]) == PERF_ID_COPY) begin
        slot = perf_slot(0, 64'(m_araddr[0]));
        if (load_copy_slot < 0) begin
          load_copy_slot  = slot;
          load_copy_first = cycle;
        end
        if (slot == load_copy_slot) begin
          load_copy_last = cycle;
          load_copy_reads++;
        end
      end
    end

    load_other.push_back(byte'(load_other_open));
    load_total.push_back(byte'(load_sort_open + load_other_open));
  end
end
/* verilator lint_on BLKSEQ */

// SORT_CYCLES holds block j-1 from the start of block j's sort until its end
initial begin
  logic [31:0] data;
  forever begin
    @(posedge clk);
    if (!load_armed) continue;
    if (load_read < load_started - 1) begin
      repeat (16) @(posedge clk);
      reg_read(0, REG_SORT_CYCLES, data);
      load_blocks[load_read].cycles = 64'(data);
      load_read++;
    end
  end
end

task automatic load_arm();
  load_blocks.delete();
  load_other.delete();
  load_total.delete();
  load_started    = 0;
  load_read       = 0;
  load_sort_open  = 0;
  load_other_open = 0;
  load_copy_slot  = -1;
  load_copy_reads = 0;
  load_armed      = 1'b1;
endtask

// Most and mean of the other streams' bursts in flight over [from, to), and
// the cycles in which all 64 write bursts were out
function automatic void load_window(input longint unsigned from, input longint unsigned to,
                                    output int most, output real mean, output int full);
  longint unsigned sum = 0;
  longint unsigned last = to;
  int index;
  most = 0;
  full = 0;
  mean = 0.0;
  if (last > load_origin + 64'(load_other.size())) last = load_origin + 64'(load_other.size());
  if (from < load_origin || last <= from) return;
  for (longint unsigned c = from; c < last; c++) begin
    index = int'(c - load_origin);
    sum += 64'(load_other[index]);
    if (int'(load_other[index]) > most) most = int'(load_other[index]);
    if (int'(load_total[index]) >= LOAD_WRITE_BURSTS) full++;
  end
  mean = real'(sum) / real'(last - from);
endfunction

// -----------------------------------------------------------------------------
// Phases of T(n, k)
// -----------------------------------------------------------------------------
function automatic longint unsigned load_pre(input longint unsigned n, input int k);
  longint unsigned c = (n + 3) / 4;
  return (c + longint'(k) + 3) / 4 + 512;
endfunction

function automatic longint unsigned load_pass(input longint unsigned n, input int k, input int m);
  longint unsigned c = (n + 3) / 4;
  longint unsigned tail = 512 + 16 * ((c < 512) ? c : 512);
  bit wide = (m == k - 1) ? (m >= 4) : (m >= 3);
  return 320 + c + (wide ? (c + 7) / 8 : 0) + tail;
endfunction

// -----------------------------------------------------------------------------
// Episodes
// -----------------------------------------------------------------------------
task automatic load_submit(inout job_t job, input bit is_large, input bit timed);
  load_block_t block;
  block = '{job.src, job.length, job.order, is_large, timed, 0, job.tag, 0, 0, 0, 0, 0};
  load_blocks.push_back(block);
  submit(job);
  load_blocks[load_blocks.size()-1].job_index = job.index;
endtask

task automatic load_wait_start(input int index, output bit seen);
  longint unsigned begin_cycle = cycle;
  seen = 1'b1;
  while (load_started <= index) begin
    if (cycle - begin_cycle > 4_000_000) begin
      fail($sformatf("sort of block %0d not seen within 4,000,000 cycles", index));
      seen = 1'b0;
      return;
    end
    @(posedge clk);
  end
endtask

// One large block of random bytes, then one short ramp block. An untimed
// short block is queued at once and sorts while the large block codes. A
// timed one is held back so that its first pass starts lead cycles after the
// first copy read of the large block, from the delays of the last episode.
task automatic load_episode(input int unsigned large_n, input int large_code,
                            input int unsigned fill_seed, input int unsigned n, input int order,
                            input bit timed, input int lead, inout longint unsigned copy_lead,
                            inout longint unsigned accept_lag);
  job_t large_job;
  job_t short_job;
  int large_index;
  int short_index;
  longint unsigned stamp;
  longint unsigned aim;
  longint unsigned submit_at;
  longint unsigned pass_start;
  bit seen;

  // Large block, copied to a destination of random alignment
  large_job = new_job_at(0, large_n, 1, large_code, 1'b0, 0, random_range(0, 127));
  fill(large_job.src, large_n, FILL_RANDOM, fill_seed);
  short_job = new_job_at(0, n, order, (n > 1024) ? 1 : 0, coin(), 0, 0);
  fill(short_job.src, n, FILL_RAMP, random32());
  short_job.check_sort = 1'b1;

  load_copy_slot = -1;
  load_copy_reads = 0;
  stamp = cycle;
  large_index = load_blocks.size();
  load_submit(large_job, 1'b1, 1'b0);
  load_wait_start(large_index, seen);
  if (!seen) return;
  accept_lag  = load_blocks[large_index].start - stamp;

  // Short block
  short_index = large_index + 1;
  if (timed) begin
    aim = load_blocks[large_index].start + copy_lead + 64'(lead);
    submit_at = aim - load_pre(64'(n), order) - LOAD_T_HIST - accept_lag;
    if (cycle > submit_at)
      note($sformatf("block %0d submitted %0d cycles after its aim", short_index, cycle - submit_at
           ));
    while (cycle < submit_at) @(posedge clk);
  end
  load_submit(short_job, 1'b0, timed);
  wait_all(0);

  // Delays for the next episode
  if (load_copy_slot < 0) begin
    fail($sformatf("no copy read seen for the large block %0d", large_index));
    return;
  end
  copy_lead = load_copy_first - load_blocks[large_index].start;
  load_blocks[short_index].copy_first = load_copy_first;
  load_blocks[short_index].copy_last = load_copy_last;
  pass_start = load_blocks[short_index].start + load_pre(64'(n), order) + LOAD_T_HIST;
  if (timed)
    load_blocks[short_index].aim_error = int'(longint'(pass_start) -
                                            longint'(load_copy_first + 64'(lead)));
  $display("RESULT load_copy block=%0d n=%0d copy_first=%0d copy_reads=%0d copy_read_cycles=%0d",
           large_index, large_n, load_copy_first - load_blocks[large_index].start, load_copy_reads,
           load_copy_last - load_copy_first);
endtask

// -----------------------------------------------------------------------------
// Results
// -----------------------------------------------------------------------------
task automatic load_report();
  load_block_t block;
  longint unsigned expected;
  longint unsigned window;
  longint unsigned pass_start;
  longint unsigned pass_end;
  longint unsigned large_end;
  int most;
  int pass_most;
  int full;
  int pass_full;
  real mean;
  real pass_mean;
  string during;
  string setting;
  logic [31:0] data;

  // The last block's figure stays in the register
  if (load_read == load_blocks.size() - 1 && load_started == load_blocks.size()) begin
    reg_read(0, REG_SORT_CYCLES, data);
    load_blocks[load_read].cycles = 64'(data);
    load_read++;
  end
  load_armed = 1'b0;
  if (load_read != load_blocks.size()) begin
    fail($sformatf(
         "%0d sorts seen and %0d SORT_CYCLES values read for %0d blocks",
         load_started,
         load_read,
         load_blocks.size()
         ));
    return;
  end

  foreach (load_blocks[b]) begin
    block = load_blocks[b];
    expected = transform_formula(64'(block.n), block.order);
    window = (block.cycles > expected) ? block.cycles : expected;
    load_window(block.start, block.start + window, most, mean, full);
    pass_start = block.start + load_pre(64'(block.n), block.order) + LOAD_T_HIST;
    pass_end   = pass_start + load_pass(64'(block.n), block.order, block.order - 1);
    load_window(pass_start, pass_end, pass_most, pass_mean, pass_full);
    if (block.is_large) during = "none";
    else if (block.timed) during = "copy";
    else during = "coding";
    $display(
        "RESULT load block=%0d job=%0d n=%0d k=%0d during=%s sort_cycles=%0d T=%0d over=%0d other_bursts_max=%0d other_bursts_mean=%0.1f full_cycles=%0d first_pass_other_max=%0d first_pass_other_mean=%0.1f first_pass_full_cycles=%0d aim_error=%0d",
        b, block.job_index, block.n, block.order, during, block.cycles, expected,
        longint'(block.cycles) - longint'(expected), most, mean, full, pass_most, pass_mean,
        pass_full, block.aim_error);

    if (block.is_large) setting = "as a large block";
    else setting = $sformatf("during the %s of block %0d", during, b - 1);
    if (block.cycles != expected)
      fail($sformatf(
           "seed %0d block %0d (job index %0d, tag %0d, n %0d, order %0d, sorted %s): SORT_CYCLES %0d against T(n, k) = %0d, off by %0d cycles (%0.2f%%)",
           seed,
           b,
           block.job_index,
           block.tag,
           block.n,
           block.order,
           setting,
           block.cycles,
           expected,
           longint'(block.cycles) - longint'(expected),
           100.0 * (real'(block.cycles) - real'(expected)) / real'(expected)
           ));

    // The overlap must really have happened
    if (block.is_large || b == 0) continue;
    large_end = load_blocks[b-1].start + load_blocks[b-1].cycles;
    if (block.timed)
      check(block.copy_first < pass_end && block.copy_last + PERF_LATENCY > pass_start, $sformatf(
            "copy reads of block %0d (cycles %0d to %0d) missed the first pass of block %0d (cycles %0d to %0d)",
            b - 1,
            block.copy_first,
            block.copy_last,
            b,
            pass_start,
            pass_end
            ));
    else
      check(block.start >= large_end && block.start + window <= block.copy_first, $sformatf(
            "sort of block %0d (cycles %0d to %0d) not inside the coding of block %0d (cycles %0d to %0d)",
            b,
            block.start,
            block.start + window,
            b - 1,
            large_end,
            block.copy_first
            ));
  end
endtask

// -----------------------------------------------------------------------------
// sort_load, sort_load_full: short blocks against a large block's coding and
// copy
// -----------------------------------------------------------------------------
// Random bytes give the largest coded stream. The large block is sorted at
// order 1, because the model's decision count of a random block changes by
// less than 0.1% from order 1 to 8 and order 1 sorts fastest. Only one short
// block can sort against each large block, because the block after it needs
// the large block's slot, which is freed only after the copy.
task automatic test_sort_load(input bit full_set);
  int sizes[$];
  int orders[$];
  int all_sizes[5] = '{1, 1024, 1536, 2044, 2048};
  int all_orders[3] = '{1, 4, 8};
  int kib;
  int lead;
  int code;
  int write_latency;
  int unsigned fill_seed;
  longint unsigned copy_lead;
  longint unsigned accept_lag;

  // Timed blocks, n and k
  if (full_set) begin
    foreach (all_sizes[s]) begin
      foreach (all_orders[o]) begin
        sizes.push_back(all_sizes[s]);
        orders.push_back(all_orders[o]);
      end
    end
  end else begin
    sizes  = '{1024, 2044};
    orders = '{1, 4};
  end
  if (!$value$plusargs("load_kib=%d", kib)) kib = full_set ? 256 : 32;
  if (!$value$plusargs("load_lead=%d", lead)) lead = 200;
  code = $clog2(kib);
  if (watchdog_limit < 8 * 1024 * longint'(kib) + 1_000_000)
    watchdog_limit = 8 * 1024 * longint'(kib) + 1_000_000;
  fill_seed = random32();

  // A write response latency above the specification's probes the margin
  if (!$value$plusargs("load_write_latency=%d", write_latency)) write_latency = PERF_LATENCY;
  u_mem.set_latency(0, PERF_LATENCY, write_latency);
  engine_init(0, code);
  clear_counts();
  load_arm();

  // The first short block sorts while the large block codes, and its episode
  // gives the delays that aim the later ones
  copy_lead  = 0;
  accept_lag = 0;
  load_episode(kib * 1024, code, fill_seed, 1024, 8, 1'b0, lead, copy_lead, accept_lag);
  foreach (sizes[i])
    load_episode(kib * 1024, code, fill_seed, sizes[i], orders[i], 1'b1, lead, copy_lead,
                 accept_lag);

  load_report();
  check_scratch_counts(0);
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
function automatic bit known_load_test(input string name);
  case (name)
    "sort_load":      return 1'b1;
    "sort_load_full": return 1'b1;
    default:          return 1'b0;
  endcase
endfunction

initial begin
  wait (test_go);
  if (test_name == "sort_load") begin
    test_sort_load(1'b0);
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "sort_load_full") begin
    test_sort_load(1'b1);
    test_done = 1'b1;
  end
end
