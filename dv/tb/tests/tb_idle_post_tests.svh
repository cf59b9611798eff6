// =============================================================================
// tb_idle_post_tests.svh
// STATUS.IDLE from the write that posts or releases a job
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
// Ways of letting a job run
localparam int IDLE_POST_PROD = 0;
localparam int IDLE_POST_FETCHED = 1;
localparam int IDLE_POST_HALTED = 2;
localparam int IDLE_POST_ENABLE = 3;
localparam int IDLE_POST_WAYS = 4;

localparam int IDLE_POST_READ_LATENCY = 8;
localparam int IDLE_POST_WRITE_LATENCY = 8;

// Write latency while four jobs hold the engine. The fifth descriptor must be
// fetched and HALT set before the first of them completes.
localparam int IDLE_POST_SLOW_WRITE = 400;

// Offsets swept, at least this many and on until a read falls after the
// completion's write response
localparam int IDLE_POST_SPAN = 64;
localparam int IDLE_POST_SPAN_LIMIT = 1000;
localparam int IDLE_POST_TINY_JOBS = 3;
localparam longint unsigned IDLE_POST_JOB_LIMIT = 50_000;

localparam logic [3:0] IDLE_POST_RUNNING = 4'(1 << STATUS_BUSY);
localparam logic [3:0] IDLE_POST_IDLE = 4'(1 << STATUS_IDLE);
localparam logic [3:0] IDLE_POST_HALTED_IDLE = 4'((1 << STATUS_IDLE) | (1 << STATUS_HALTED));

// Write acceptance minus read acceptance for a write and a read raised together
int idle_post_skew;

typedef struct {
  int unsigned     reads;
  int unsigned     early;
  int unsigned     jobs;
  longint unsigned shortest;
  longint unsigned longest;
  int              span;
} idle_post_stats_t;

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
function automatic string idle_post_name(input int way);
  case (way)
    IDLE_POST_PROD:    return "DQ_PROD written to an idle engine";
    IDLE_POST_FETCHED: return "HALT cleared with a fetched descriptor";
    IDLE_POST_HALTED:  return "HALT cleared with a descriptor posted under HALT";
    IDLE_POST_ENABLE:  return "ENABLE set with a descriptor posted";
    default:           return $sformatf("way %0d", way);
  endcase
endfunction

function automatic string idle_post_bits(input logic [31:0] data);
  return $sformatf("0x%08h (IDLE %0b HALTED %0b FATAL %0b BUSY %0b)", data, data[STATUS_IDLE],
                   data[STATUS_HALTED], data[STATUS_FATAL], data[STATUS_BUSY]);
endfunction

task automatic idle_post_calibrate();
  logic [31:0] data;
  @(posedge clk);
  lite_access('{1'b1, REG_IRQ_ENABLE, 32'h1f, 0, 1'b1, REG_ID, 0}, data);
  idle_post_skew = int'(longint'(write_accept_cycle()) - longint'(lite_ar_cycle));
  check(data == ID_VALUE, $sformatf("ID reads 0x%08h", data));
  note($sformatf("a write and a read raised together are accepted %0d cycles apart",
                 idle_post_skew));
endtask

// Writes a register and reads STATUS exactly offset cycles after the write
// is performed
task automatic idle_post_timed(input logic [11:0] addr, input logic [31:0] value,
                               input int offset, input string what, output logic [31:0] status,
                               output longint unsigned written, output longint unsigned read_at,
                               output bit aligned);
  int lag = offset + idle_post_skew;
  int write_lag = (lag < 0) ? -lag : 0;
  int read_lag = (lag > 0) ? lag : 0;

  lite_access('{1'b1, addr, value, write_lag, 1'b1, REG_STATUS, read_lag}, status);
  written = write_accept_cycle();
  read_at = lite_ar_cycle;
  aligned = (read_at == written + 64'(offset));
  check(aligned, $sformatf(
        "%s: STATUS read accepted at cycle %0d, %0d cycles after the write at cycle %0d, aimed at %0d",
        what,
        read_at,
        longint'(read_at) - longint'(written),
        written,
        offset
        ));
endtask

// Polls STATUS until a completion write response is seen
task automatic idle_post_poll(input longint unsigned mark, input string what,
                              output longint unsigned read_cycles[$],
                              output logic [31:0] values[$], output bit reached);
  logic [31:0] data;
  longint unsigned start = cycle;
  read_cycles.delete();
  values.delete();
  reached = 1'b1;
  while (cmpl_b_count == mark) begin
    if (cycle - start > IDLE_POST_JOB_LIMIT) begin
      fail($sformatf("%s: no completion write response within %0d cycles", what,
                     IDLE_POST_JOB_LIMIT));
      reached = 1'b0;
      return;
    end
    reg_read(0, REG_STATUS, data);
    read_cycles.push_back(lite_ar_cycle);
    values.push_back(data);
  end
endtask

// Every read accepted up to the completion's write response must find the
// engine busy. Later reads may find it either way.
function automatic bit idle_post_judge(input logic [31:0] data, input longint unsigned read_at,
                                       input longint unsigned written,
                                       input longint unsigned response, input string what,
                                       inout idle_post_stats_t stats);
  bit early = (read_at <= response);
  bit good;
  string other = early ? "" : " or the idle value";
  stats.reads++;
  if (early) begin
    stats.early++;
    good = (data[3:0] == IDLE_POST_RUNNING);
  end else begin
    good = (data[3:0] == IDLE_POST_RUNNING || data[3:0] == IDLE_POST_IDLE);
  end
  check(good, $sformatf(
        "%s: STATUS %s read %0d cycles after the write, completion response at %0d, expected IDLE 0 and BUSY 1%s",
        what,
        idle_post_bits(
            data
        ),
        read_at - written,
        response - written,
        other
        ));
  return early;
endfunction

// Puts the job's descriptor in the ring so that one write lets it run. The
// job is held from then on, which opens it to the stream checks but keeps the
// completion monitor off the register port.
task automatic idle_post_prepare(input int way, inout job_t job, output bit ok);
  logic [31:0] data;
  job_t filler;
  longint unsigned mark;
  int unsigned consumed;
  bit reached;

  ok = 1'b0;
  case (way)
    IDLE_POST_PROD: begin
      post_job(job);
      held_jobs.push_back(job);
    end

    // Four slow jobs take every context, so the fifth descriptor is fetched
    // and waits in the queue when HALT is set
    IDLE_POST_FETCHED: begin
      u_mem.set_latency(0, IDLE_POST_READ_LATENCY, IDLE_POST_SLOW_WRITE);
      mark = cmpl_b_count;
      for (int j = 0; j < 4; j++) begin
        filler = zero_job(0);
        post_job(filler);
        held_jobs.push_back(filler);
      end
      post_job(job);
      ring_doorbell(0);
      wait_reg(0, REG_DQ_CONS, 32'hffff, dq_prod[0], 5_000,
               "DQ_CONS with four jobs in the engine", reached);
      if (!reached) return;
      reg_write(0, REG_CTRL, (32'd1 << CTRL_ENABLE) | (32'd1 << CTRL_HALT));
      if (cmpl_b_count != mark) begin
        fail("a completion was written before HALT was set behind four jobs");
        return;
      end
      u_mem.set_latency(0, IDLE_POST_READ_LATENCY, IDLE_POST_WRITE_LATENCY);
      release_held();
      wait_all(0);
      wait_reg(0, REG_STATUS, 32'hf, 32'(IDLE_POST_HALTED_IDLE), IDLE_POST_JOB_LIMIT,
               "STATUS after four jobs with HALT set", reached);
      if (!reached) return;
      expect_reg(0, REG_DQ_CONS, 32'hffff, dq_prod[0], "DQ_CONS with a fetched job waiting");
      expect_reg(0, REG_CQ_PROD, 32'hffff, job.index, "CQ_PROD with a fetched job waiting");
      held_jobs.push_back(job);
    end

    // Posted and not fetched, under HALT or with ENABLE 0
    IDLE_POST_HALTED, IDLE_POST_ENABLE: begin
      bit halted = (way == IDLE_POST_HALTED);
      string held = halted ? "under HALT" : "and ENABLE 0";
      reg_write(0, REG_CTRL, halted ? (32'd1 << CTRL_ENABLE) | (32'd1 << CTRL_HALT) : 32'd0);
      reg_read(0, REG_DQ_CONS, data);
      consumed = 32'(data[15:0]);
      post_job(job);
      held_jobs.push_back(job);
      ring_doorbell(0);
      repeat (4 * IDLE_POST_READ_LATENCY) @(posedge clk);
      expect_reg(0, REG_DQ_CONS, 32'hffff, consumed,
                 $sformatf("DQ_CONS with a job posted %s", held));
      expect_reg(0, REG_STATUS, 32'hf, 32'(halted ? IDLE_POST_HALTED_IDLE : IDLE_POST_IDLE),
                 $sformatf("STATUS with a job posted %s", held));
    end

    default: begin
      fail($sformatf("no way %0d of letting a job run", way));
      return;
    end
  endcase
  ok = 1'b1;
endtask

// One job let run by a timed write, STATUS read offset cycles after it and
// then polled until the completion response. The completion is checked
// against the model before the engine is left idle again.
task automatic idle_post_run(input int way, input int offset, inout idle_post_stats_t stats,
                             output bit past, output bit ok);
  string what = $sformatf("%s, read aimed at offset %0d", idle_post_name(way), offset);
  logic [11:0] addr = (way == IDLE_POST_PROD) ? REG_DQ_PROD : REG_CTRL;
  logic [31:0] value = (way == IDLE_POST_PROD) ? dq_prod[0] : (32'd1 << CTRL_ENABLE);
  longint unsigned mark = cmpl_b_count;
  longint unsigned written;
  longint unsigned read_at;
  longint unsigned response;
  longint unsigned poll_cycles[$];
  logic [31:0] poll_values[$];
  logic [31:0] status;
  bit aligned;
  bit reached;

  ok = 1'b0;
  past = 1'b0;
  kick();
  idle_post_timed(addr, value, offset, what, status, written, read_at, aligned);
  if (!aligned) return;
  idle_post_poll(mark, what, poll_cycles, poll_values, reached);
  if (!reached) return;
  response = cmpl_b_cycle;

  past = !idle_post_judge(status, read_at, written, response, what, stats);
  foreach (poll_values[i])
    void'(idle_post_judge(poll_values[i], poll_cycles[i], written, response, what, stats));
  stats.jobs++;
  if (stats.jobs == 1 || response - written < stats.shortest) stats.shortest = response - written;
  if (response - written > stats.longest) stats.longest = response - written;

  release_held();
  wait_all(0);
  check(cmpl_b_count == mark + 1, $sformatf("%s: %0d completion write responses for one job", what,
                                            cmpl_b_count - mark));
  wait_reg(0, REG_STATUS, 32'hf, 32'(IDLE_POST_IDLE), IDLE_POST_JOB_LIMIT, $sformatf(
           "%s: STATUS after the job", what), reached);
  ok = reached;
endtask

// Zero-length jobs at every offset from 1 until a read falls after the
// completion, then a few short jobs at random offsets
task automatic idle_post_sweep(input int way, output bit ok);
  idle_post_stats_t stats = '{0, 0, 0, 0, 0, 0};
  job_t job;
  bit past;

  ok = 1'b0;
  for (int offset = 1; ; offset++) begin
    if (offset > IDLE_POST_SPAN_LIMIT) begin
      fail($sformatf("%s: a read at offset %0d still came before the completion",
                     idle_post_name(way), IDLE_POST_SPAN_LIMIT));
      return;
    end
    job = zero_job(0);
    idle_post_prepare(way, job, ok);
    if (!ok) return;
    idle_post_run(way, offset, stats, past, ok);
    if (!ok) return;
    stats.span = offset;
    if (past && offset >= IDLE_POST_SPAN) break;
  end

  for (int j = 0; j < IDLE_POST_TINY_JOBS; j++) begin
    job = tiny_job(0);
    idle_post_prepare(way, job, ok);
    if (!ok) return;
    idle_post_run(way, random_range(1, IDLE_POST_SPAN), stats, past, ok);
    if (!ok) return;
  end
  ok = 1'b1;

  note($sformatf(
       "%s: offsets 1 to %0d, %0d jobs of %0d to %0d cycles up to the completion response, %0d of %0d STATUS reads before it",
       idle_post_name(way),
       stats.span,
       stats.jobs,
       stats.shortest,
       stats.longest,
       stats.early,
       stats.reads
       ));
endtask

// -----------------------------------------------------------------------------
// idle_post: STATUS reads IDLE 0 and BUSY 1 from the cycle after the DQ_PROD
// or CTRL write that lets a job run up to the job's completion response. The
// job is posted to an idle queue, released from HALT with its descriptor
// fetched or not yet fetched, or released by setting ENABLE.
// -----------------------------------------------------------------------------
task automatic test_idle_post();
  job_t job;
  bit ok;

  engine_init(0, 2);
  set_axil_delay(0);
  u_mem.set_latency(0, IDLE_POST_READ_LATENCY, IDLE_POST_WRITE_LATENCY);
  idle_post_calibrate();

  for (int way = 0; way < IDLE_POST_WAYS; way++) begin
    idle_post_sweep(way, ok);
    if (!ok) return;
    reg_write(0, REG_CTRL, 32'd1 << CTRL_ENABLE);
  end

  // A job with data after the sweeps
  clear_irq(0);
  set_axil_delay(2);
  u_mem.set_latency(0, 200, 200);
  job = filled_job(0, 1500, 3, 0, 1'b1, FILL_TEXT);
  run_checked(job);
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
function automatic bit known_idle_post_test(input string name);
  return name == "idle_post";
endfunction

initial begin
  wait (test_go);
  if (test_name == "idle_post") begin
    test_idle_post();
    test_done = 1'b1;
  end
end
