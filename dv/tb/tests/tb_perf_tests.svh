// =============================================================================
// tb_perf_tests.svh
// Whole-engine throughput and runs at the size limits
// =============================================================================

// -----------------------------------------------------------------------------
// Block events per instance
// -----------------------------------------------------------------------------
localparam int PERF_MAX_BLOCKS = 64;
localparam int PERF_ID_COPY = 8;
localparam int PERF_ID_COMPLETION = 9;
localparam int PERF_LATENCY = 200;

// Descriptor fetch, stream header, end marker and completion, one round trip
// each, and the handshakes between units (doc/design.rst section 4)
localparam longint unsigned PERF_JOB_OVERHEAD = 4 * PERF_LATENCY + 1024;

bit              perf_armed   [INST];
longint unsigned perf_src     [INST];
longint unsigned perf_dst     [INST];
longint unsigned perf_block   [INST];
int              perf_count   [INST];
longint unsigned perf_header  [INST] [PERF_MAX_BLOCKS];
longint unsigned perf_submit  [INST];
longint unsigned perf_done    [INST];
longint unsigned sort_start   [INST] [PERF_MAX_BLOCKS];
longint unsigned code_start   [INST] [PERF_MAX_BLOCKS];
longint unsigned copy_start   [INST] [PERF_MAX_BLOCKS];
longint unsigned header_resp  [INST] [PERF_MAX_BLOCKS];
longint unsigned sort_time    [INST] [PERF_MAX_BLOCKS];
longint unsigned code_time    [INST] [PERF_MAX_BLOCKS];
int              sorts_seen   [INST];
int              codings_seen [INST];
int              copies_seen  [INST];
int              sorts_read   [INST];
int              codings_read [INST];
int              coding_slot  [INST];
int              copy_slot    [INST];
int              writer_tags  [INST] [$];

initial begin
  for (int i = 0; i < INST; i++) perf_armed[i] = 1'b0;
end

// Slot of the scratch area that holds addr, or -1
function automatic int perf_slot(input int inst, input longint unsigned addr);
  longint unsigned base;
  for (int s = 0; s < 2; s++) begin
    base = l_buffer(inst, s);
    if (addr >= base && addr < base + slot_bytes(scratch_code[inst])) return s;
  end
  return -1;
endfunction

// The sort of block j is the first to read its source bytes. Coding reads
// and copy reads alternate between the two slots, block by block.
function automatic void perf_read(input int inst, input int id, input longint unsigned addr);
  int slot = perf_slot(inst, addr);
  longint unsigned block;

  if (id <= 3) begin
    if (addr >= perf_src[inst] &&
        addr < perf_src[inst] + perf_block[inst] * longint'(perf_count[inst])) begin
      block = (addr - perf_src[inst]) / perf_block[inst];
      if (int'(block) == sorts_seen[inst]) begin
        sort_start[inst][sorts_seen[inst]] = cycle;
        sorts_seen[inst]++;
      end
    end
  end else if (id <= 7) begin
    if (slot >= 0 && codings_seen[inst] < perf_count[inst] &&
        (codings_seen[inst] == 0 || slot != coding_slot[inst])) begin
      code_start[inst][codings_seen[inst]] = cycle;
      coding_slot[inst] = slot;
      codings_seen[inst]++;
    end
  end else if (id == PERF_ID_COPY) begin
    if (slot >= 0 && copies_seen[inst] < perf_count[inst] &&
        (copies_seen[inst] == 0 || slot != copy_slot[inst])) begin
      copy_start[inst][copies_seen[inst]] = cycle;
      copy_slot[inst] = slot;
      copies_seen[inst]++;
    end
  end
endfunction

// Stream writer bursts are tagged with the block whose header they touch.
// The header is written after the copy, so the last response of a tagged
// burst is the header's own.
function automatic void perf_writer_burst(input int inst, input longint unsigned addr,
                                          input int beats);
  longint unsigned last = addr + 32 * longint'(beats) - 1;
  longint unsigned head;
  int tag = -1;
  for (int b = 0; b < perf_count[inst]; b++) begin
    head = perf_dst[inst] + perf_header[inst][b];
    if (addr <= head + 31 && last >= head) tag = b;
  end
  writer_tags[inst].push_back(tag);
endfunction

// The counters are read by the sampler and the tests in the same time step
/* verilator lint_off BLKSEQ */
always @(posedge clk) begin
  int tag;
  for (int g = 0; g < INST; g++) begin
    if (!rst_n[g] || !perf_armed[g]) continue;

    if (m_arvalid[g] && m_arready[g]) perf_read(g, int'(m_arid[g]), 64'(m_araddr[g]));
    if (m_awvalid[g] && m_awready[g] && int'(m_awid[g]) == PERF_ID_COPY)
      perf_writer_burst(g, 64'(m_awaddr[g]), int'(m_awlen[g]) + 1);

    if (m_bvalid[g] && m_bready[g]) begin
      if (int'(m_bid[g]) == PERF_ID_COPY && writer_tags[g].size() != 0) begin
        tag = writer_tags[g].pop_front();
        if (tag >= 0) header_resp[g][tag] = cycle;
      end
      if (int'(m_bid[g]) == PERF_ID_COMPLETION && perf_done[g] == 0) perf_done[g] = cycle;
    end

    if (s_awvalid[g] && s_awready[g] && s_awaddr[g] == REG_DQ_PROD && perf_submit[g] == 0)
      perf_submit[g] = cycle;
  end
end
/* verilator lint_on BLKSEQ */

// SORT_CYCLES holds block j-1 once block j starts to sort, and CODE_CYCLES
// holds block j-1 once block j starts to code. The last block is read after
// the completion.
for (genvar g = 0; g < INST; g++) begin : g_perf_sampler
  initial begin
    logic [31:0] data;
    forever begin
      @(posedge clk);
      if (!perf_armed[g]) continue;
      if (sorts_read[g] < sorts_seen[g] - 1) begin
        repeat (16) @(posedge clk);
        reg_read(g, REG_SORT_CYCLES, data);
        sort_time[g][sorts_read[g]] = 64'(data);
        sorts_read[g]++;
      end
      if (codings_read[g] < codings_seen[g] - 1) begin
        repeat (16) @(posedge clk);
        reg_read(g, REG_CODE_CYCLES, data);
        code_time[g][codings_read[g]] = 64'(data);
        codings_read[g]++;
      end
    end
  end
end

// -----------------------------------------------------------------------------
// Arming and the bound
// -----------------------------------------------------------------------------
// The model's stream gives the header offsets ahead of the run
function automatic void perf_arm(input job_t job);
  int inst = job.inst;
  longint unsigned expected = model_length(job);
  if (expected == 0) fail($sformatf("%s: model refused the job", job_text(job)));
  perf_src[inst]   = job.src;
  perf_dst[inst]   = job.dst;
  perf_block[inst] = block_bytes(job.code);
  perf_count[inst] = int'(dbs_model_dpi_block_count(model));
  if (perf_count[inst] > PERF_MAX_BLOCKS) begin
    fail($sformatf("%s: %0d blocks, at most %0d tracked", job_text(job), perf_count[inst],
                   PERF_MAX_BLOCKS));
    perf_count[inst] = PERF_MAX_BLOCKS;
  end
  for (int b = 0; b < perf_count[inst]; b++) begin
    perf_header[inst][b] = dbs_model_dpi_block_offset(model, b);
    sort_start[inst][b]  = 0;
    code_start[inst][b]  = 0;
    copy_start[inst][b]  = 0;
    header_resp[inst][b] = 0;
    sort_time[inst][b]   = 0;
    code_time[inst][b]   = 0;
  end
  perf_submit[inst]  = 0;
  perf_done[inst]    = 0;
  sorts_seen[inst]   = 0;
  codings_seen[inst] = 0;
  copies_seen[inst]  = 0;
  sorts_read[inst]   = 0;
  codings_read[inst] = 0;
  coding_slot[inst]  = -1;
  copy_slot[inst]    = -1;
  writer_tags[inst].delete();
  perf_armed[inst] = 1'b1;
endfunction

// Checks the job time against T_0 + sum(S + C + X) - sum min(S_j, C_j-1) and
// returns the job time, or 0 when an event is missing
task automatic perf_report(input job_t job, input bit exact_sort, output longint unsigned cycles);
  int inst = job.inst;
  int blocks = perf_count[inst];
  longint unsigned start = cycle;
  longint unsigned expected_sort;
  longint unsigned block_n;
  longint unsigned copy_time;
  longint unsigned sum_sort = 0;
  longint unsigned sum_code = 0;
  longint unsigned sum_copy = 0;
  longint unsigned overlap = 0;
  longint unsigned bound;
  longint unsigned serial;
  logic [31:0] data;

  cycles = 0;
  while (sorts_read[inst] < blocks - 1 || codings_read[inst] < blocks - 1) begin
    if (cycle - start > 100_000) break;
    @(posedge clk);
  end
  perf_armed[inst] = 1'b0;
  reg_read(inst, REG_SORT_CYCLES, data);
  sort_time[inst][blocks-1] = 64'(data);
  reg_read(inst, REG_CODE_CYCLES, data);
  code_time[inst][blocks-1] = 64'(data);

  if (sorts_seen[inst] != blocks || codings_seen[inst] != blocks || copies_seen[inst] != blocks ||
      sorts_read[inst] != blocks - 1 || codings_read[inst] != blocks - 1 ||
      perf_submit[inst] == 0 || perf_done[inst] == 0) begin
    fail($sformatf(
         "%s: events incomplete (%0d sorts, %0d codings, %0d copies of %0d blocks, %0d and %0d register reads, submit %0d, completion %0d), bound not checked",
         job_text(
             job
         ),
         sorts_seen[inst],
         codings_seen[inst],
         copies_seen[inst],
         blocks,
         sorts_read[inst],
         codings_read[inst],
         perf_submit[inst],
         perf_done[inst]
         ));
    return;
  end

  // Per block
  for (int b = 0; b < blocks; b++) begin
    block_n = (b == blocks - 1) ? 64'(job.length) - longint'(b) * perf_block[inst] :
        perf_block[inst];
    expected_sort = dbs_model_dpi_sort_cycles(block_n[31:0], job.order);
    if (header_resp[inst][b] <= copy_start[inst][b]) begin
      fail($sformatf("%s block %0d: no header response after the copy", job_text(job), b));
      return;
    end
    copy_time = header_resp[inst][b] - copy_start[inst][b];
    $display(
        "RESULT block inst=%0d block=%0d n=%0d sort_start=%0d code_start=%0d copy_start=%0d header_response=%0d sort_cycles=%0d code_cycles=%0d copy_cycles=%0d",
        inst, b, block_n, sort_start[inst][b] - perf_submit[inst],
        code_start[inst][b] - perf_submit[inst], copy_start[inst][b] - perf_submit[inst],
        header_resp[inst][b] - perf_submit[inst], sort_time[inst][b], code_time[inst][b],
        copy_time);
    if (exact_sort)
      check(sort_time[inst][b] == expected_sort, $sformatf(
            "%s block %0d: SORT_CYCLES %0d, T(n, k) = %0d",
            job_text(
                job
            ),
            b,
            sort_time[inst][b],
            expected_sort
            ));
    else if (sort_time[inst][b] != expected_sort)
      note($sformatf(
           "instance %0d block %0d: SORT_CYCLES %0d against T(n, k) = %0d on the shared memory",
           inst,
           b,
           sort_time[inst][b],
           expected_sort
           ));
    sum_sort += sort_time[inst][b];
    sum_code += code_time[inst][b];
    sum_copy += copy_time;
    if (b > 0) begin
      overlap += (sort_time[inst][b] < code_time[inst][b-1]) ? sort_time[inst][b] :
          code_time[inst][b-1];
      check(sort_start[inst][b] < code_start[inst][b-1] + code_time[inst][b-1], $sformatf(
            "%s: sort of block %0d started at cycle %0d, after coding of block %0d ended at %0d",
            job_text(
                job
            ),
            b,
            sort_start[inst][b],
            b - 1,
            code_start[inst][b-1] + code_time[inst][b-1]
            ));
    end
  end

  // Job
  cycles = perf_done[inst] - perf_submit[inst];
  serial = sum_sort + sum_code;
  bound  = PERF_JOB_OVERHEAD + serial + sum_copy - overlap;
  $display(
      "RESULT job inst=%0d blocks=%0d n=%0d k=%0d cycles=%0d bytes_per_cycle=%0.4f sort_plus_code=%0d copy=%0d promised_overlap=%0d bound=%0d saved=%0d",
      inst, blocks, job.length, job.order, cycles, real'(job.length) / real'(cycles), serial,
      sum_copy, overlap, bound, longint'(serial) - longint'(cycles));
  check(cycles <= bound, $sformatf(
        "%s: job took %0d cycles, bound T_0 + sum(S + C + X) - sum min(S_j, C_j-1) = %0d",
        job_text(
            job
        ),
        cycles,
        bound
        ));
endtask

// -----------------------------------------------------------------------------
// throughput: one job of equal blocks of text per instance, all at once
// -----------------------------------------------------------------------------
task automatic test_throughput(input int default_kib, input int instances);
  job_t jobs[INST];
  int kib;
  int blocks;
  int order;
  int code;
  longint unsigned cycles[INST];
  longint unsigned first_submit;
  longint unsigned last_done;
  longint unsigned total;

  if (engines < instances) begin
    fail($sformatf("%s needs the second engine (+two)", test_name));
    return;
  end
  if (!$value$plusargs("tp_kib=%d", kib)) kib = default_kib;
  if (!$value$plusargs("tp_blocks=%d", blocks)) blocks = 4;
  if (!$value$plusargs("tp_order=%d", order)) order = 4;
  code = $clog2(kib);
  total = longint'(blocks) * longint'(kib) * 1024;
  if (watchdog_limit < 8 * total + 1_000_000) watchdog_limit = 8 * total + 1_000_000;

  for (int i = 0; i < instances; i++) begin
    u_mem.set_latency(i, PERF_LATENCY, PERF_LATENCY);
    engine_init(i, code);
    jobs[i] = new_job(i, total[31:0], order, code, 1'b0);
    fill(jobs[i].src, jobs[i].length, FILL_TEXT, 1);
    perf_arm(jobs[i]);
  end

  if (instances == 1) begin
    submit(jobs[0]);
  end else begin
    fork
      submit(jobs[0]);
      submit(jobs[INST-1]);
    join
  end
  for (int i = 0; i < instances; i++) wait_done(jobs[i]);

  first_submit = '1;
  last_done = 0;
  for (int i = 0; i < instances; i++) begin
    perf_report(jobs[i], instances == 1, cycles[i]);
    if (perf_submit[i] < first_submit) first_submit = perf_submit[i];
    if (perf_done[i] > last_done) last_done = perf_done[i];
  end
  if (instances > 1 && last_done > first_submit)
    $display("RESULT together instances=%0d bytes=%0d cycles=%0d bytes_per_cycle=%0.4f",
             instances, longint'(instances) * total, last_done - first_submit,
             real'(longint'(instances) * total) / real'(last_done - first_submit));
endtask

// -----------------------------------------------------------------------------
// ratio_text, ratio_log, max_block: one large block through the top
// -----------------------------------------------------------------------------
// The stream is compared with the model and decoded by the scoreboard. The
// script dv/scripts/ratio_top.py takes the stream length and CRC from the
// RESULT line and compares them with bz2 on the same generated bytes.
task automatic large_block(input string set_name, input int kind, input int unsigned fill_seed,
                           input int code, input int order);
  job_t job;
  longint unsigned cycles;
  longint unsigned offset;
  int unsigned n = 32'd1024 << code;

  if (watchdog_limit < 8 * longint'(n) + 1_000_000) watchdog_limit = 8 * longint'(n) + 1_000_000;
  u_mem.set_latency(0, PERF_LATENCY, PERF_LATENCY);
  engine_init(0, code);
  job = new_job(0, n, order, code, 1'b0);
  fill(job.src, n, kind, fill_seed);
  perf_arm(job);
  run_checked(job);
  perf_report(job, 1'b1, cycles);

  offset = perf_header[0][0];
  $display("RESULT large set=%s seed=%0d n=%0d k=%0d stream=%0d crc=0x%08h job_cycles=%0d", set_name,
           fill_seed, n, order, last_completion[0].length, u_mem.read_word(job.dst + offset + 8),
           cycles);
endtask

task automatic test_max_block();
  int order;
  if (!$value$plusargs("mb_order=%d", order)) order = 2;
  large_block("text", FILL_TEXT, 1, 14, order);
endtask

// Every rank of a block of zero bytes is zero, so each lane codes the longest
// run the specification allows, RUN(4,194,304)
task automatic test_max_block_zero();
  large_block("zero", FILL_CONSTANT, 0, 14, 2);
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
function automatic bit known_perf_test(input string name);
  case (name)
    "throughput":         return 1'b1;
    "throughput_two":     return 1'b1;
    "throughput_mib":     return 1'b1;
    "throughput_two_mib": return 1'b1;
    "ratio_text":         return 1'b1;
    "ratio_log":          return 1'b1;
    "max_block":          return 1'b1;
    "max_block_zero":     return 1'b1;
    default:              return 1'b0;
  endcase
endfunction

initial begin
  wait (test_go);
  if (test_name == "throughput") begin
    test_throughput(16, 1);
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "throughput_two") begin
    test_throughput(16, 2);
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "throughput_mib") begin
    test_throughput(1024, 1);
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "throughput_two_mib") begin
    test_throughput(1024, 2);
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "ratio_text") begin
    large_block("text", FILL_TEXT, 1, 12, 6);
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "ratio_log") begin
    large_block("log", FILL_LOG, 2, 12, 6);
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "max_block") begin
    test_max_block();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "max_block_zero") begin
    test_max_block_zero();
    test_done = 1'b1;
  end
end
