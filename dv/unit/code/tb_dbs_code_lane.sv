// =============================================================================
// tb_dbs_code_lane.sv
// Coding lane against the reference model and a memory model
// =============================================================================

module tb_dbs_code_lane;
  import dbs_pkg::*;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  import "DPI-C" function void tbc_l_clear();
  import "DPI-C" function int tbc_l_size();
  import "DPI-C" function int tbc_l_byte(input int index);
  import "DPI-C" function void tbc_l_append_random(
    input int seed,
    input int count,
    input int alphabet
  );
  import "DPI-C" function int tbc_l_append_text(
    input int seed,
    input int count,
    input int order,
    input int kind
  );
  import "DPI-C" function int tbc_lane_encode(
    input int start,
    input int count,
    input int second_chance
  );
  import "DPI-C" function int tbc_lane_byte(input int index);
  import "DPI-C" function longint tbc_lane_decisions();
  import "DPI-C" function int tbc_lane_tokens();
  import "DPI-C" function int tbc_lane_resets();
  import "DPI-C" function int tbc_lane_reset_token(input int index);
  import "DPI-C" function int tbc_lane_decode_check(
    input int start,
    input int count,
    input int second_chance
  );

  localparam int LATENCY = 200;
  localparam int FLUSH_LATENCY = 1500;
  localparam int STOP_LATENCY_MIN = 2;
  localparam int STOP_LATENCY_MAX = 4;
  localparam int READ_SLOTS = 2;
  localparam int WRITE_HOLD = 20000;
  localparam int GEN_TEXT = 0;
  localparam int GEN_LOG = 1;
  localparam longint L_BASE = 64'h0000_1234_0000;
  localparam longint OUT_BASE = 64'h0000_5678_0000;

  // ---------------------------------------------------------------------------
  // Clock, reset and pass counts
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n = 1'b0;
  longint now = 0;
  int     passed = 0;
  int     failed = 0;
  int     errors = 0;

  int     rd_req_rate = 100;
  int     rd_data_rate = 100;
  int     wr_cmd_rate = 100;
  int     wr_data_rate = 100;
  int     res_rate = 100;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) now <= now + 1;

  // ---------------------------------------------------------------------------
  // Lane under test
  // ---------------------------------------------------------------------------
  logic                     cmd_valid;
  logic                     cmd_ready;
  code_cmd_t                cmd;
  logic                     res_valid;
  logic                     res_ready;
  code_res_t                res;
  logic                     stop;
  logic                     rd_req_valid;
  logic                     rd_req_ready;
  rd_req_t                  rd_req;
  logic                     rd_data_valid;
  logic                     rd_data_ready;
  rd_data_t                 rd_data;
  logic                     rd_cancel;
  logic                     rd_busy;
  logic                     wr_cmd_valid;
  logic                     wr_cmd_ready;
  wr_cmd_t                  wr_cmd;
  logic                     wr_data_valid;
  logic                     wr_data_ready;
  wr_data_t                 wr_data;
  logic                     wr_resp_valid;
  logic                     wr_resp_err;
  logic      [WR_CNT_W-1:0] wr_inflight;

  dbs_code_lane u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cmd_valid    (cmd_valid),
      .o_cmd_ready    (cmd_ready),
      .i_cmd          (cmd),
      .o_res_valid    (res_valid),
      .i_res_ready    (res_ready),
      .o_res          (res),
      .i_stop         (stop),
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

  // ---------------------------------------------------------------------------
  // Memory
  // ---------------------------------------------------------------------------
  byte unsigned mem        [longint];
  bit           written    [longint];
  longint       write_low;
  longint       write_high;

  function automatic void error(input string text);
    $display("ERROR at cycle %0d: %s", now, text);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Memory errors and the scheduler's stop
  // ---------------------------------------------------------------------------
  typedef enum {
    FAULT_NONE,
    FAULT_READ_FIRST,
    FAULT_READ_MID,
    FAULT_READ_LAST,
    FAULT_WRITE_FIRST,
    FAULT_WRITE_FLUSH,
    FAULT_WRITE_LAST
  } fault_e;

  fault_e fault;
  longint fault_burst;
  bit     fault_done;
  int     stop_delay;
  int     stop_after;
  longint stop_due;
  bit     stop_on_last;
  int     error_reports;
  int     resp_latency;

  // The stop follows an error report by the scheduler's latency
  function automatic void report_error(input longint at);
    error_reports++;
    if ((stop_due < 0) || (at + stop_delay < stop_due)) stop_due = at + stop_delay;
  endfunction

  // Port events of the current command
  longint    first_beat_time;
  longint    last_beat_time;
  longint    last_offer_time;
  longint    cancel_time;
  longint    stop_time;
  longint    res_time;
  bit        stop_in_command;
  bit        read_open;
  code_res_t res_seen;

  // ---------------------------------------------------------------------------
  // Read stream: 512-byte bursts into two buffer slots, 200 cycles each
  // ---------------------------------------------------------------------------
  typedef struct {
    longint      addr;
    logic [31:0] keep;
    bit          last;
    bit          burst_end;
    int          burst;
    bit          err;
  } beat_t;

  beat_t  rd_beats     [$];
  longint burst_arrival[$];
  int     bursts_total;
  int     slots_used;
  longint busy_until;
  int     rd_requests;
  int     rd_cancels;

  function automatic rd_data_t beat_payload(input beat_t beat);
    rd_data_t payload;
    payload      = '0;
    payload.keep = beat.keep;
    payload.last = beat.last;
    payload.err  = beat.err;
    for (int i = 0; i < 32; i++) begin
      automatic longint a = beat.addr + i;
      payload.data[8*i+:8] = mem.exists(a) ? mem[a] : 8'hA5;
    end
    return payload;
  endfunction

  function automatic void read_accept(input longint addr, input longint len);
    longint first = addr & ~64'd31;
    longint stop_addr = addr + len;
    longint a = first;
    int     burst = bursts_total;
    int     last_burst = int'(((stop_addr - 1) >> 9) - (addr >> 9));
    case (fault)
      FAULT_READ_FIRST: fault_burst = bursts_total;
      FAULT_READ_MID:   fault_burst = bursts_total + last_burst / 2;
      FAULT_READ_LAST:  fault_burst = bursts_total + last_burst;
      default:          fault_burst = -1;
    endcase
    while (a < stop_addr) begin
      beat_t beat;
      beat.addr = a;
      beat.keep = '0;
      for (int i = 0; i < 32; i++)
      beat.keep[i] = (a + longint'(i) >= addr) && (a + longint'(i) < stop_addr);
      beat.last      = (a + 32 >= stop_addr);
      beat.burst_end = beat.last || (((a + 32) % 512) == 0);
      beat.burst     = burst;
      beat.err       = (burst == fault_burst);
      rd_beats.push_back(beat);
      if (beat.burst_end) burst++;
      a += 32;
    end
    bursts_total = burst;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready  <= 1'b0;
      rd_data_valid <= 1'b0;
      rd_beats.delete();
      burst_arrival.delete();
      bursts_total = 0;
      slots_used   = 0;
      busy_until   = 0;
      stop <= 1'b0;
    end else begin
      automatic bit keep_valid = 1'b0;
      if (rd_req_valid && rd_req_ready) begin
        rd_requests++;
        if (rd_req.len == 0) error("read request of zero bytes");
        if (rd_req.job != cmd.job) error("read request of the wrong job");
        read_accept(longint'(rd_req.addr), longint'(rd_req.len));
      end

      // Delivery
      if (rd_data_valid && rd_data_ready) begin
        automatic beat_t beat = rd_beats.pop_front();
        if (beat.burst_end) slots_used--;
      end else if (rd_data_valid) begin
        keep_valid = 1'b1;
      end

      // Cancel drops all data left, and the issued bursts still return
      if (rd_cancel) begin
        rd_cancels++;
        foreach (burst_arrival[k]) if (burst_arrival[k] > busy_until) busy_until = burst_arrival[k];
        rd_beats.delete();
        bursts_total = burst_arrival.size();
        slots_used   = 0;
        keep_valid   = 1'b0;
      end

      // Burst issue into free slots
      if ((burst_arrival.size() < bursts_total) && (slots_used < READ_SLOTS)) begin
        // A failing burst is reported with its first beat, and its beats are
        // handed out only after the last one has arrived.
        if (burst_arrival.size() == fault_burst) begin
          automatic int beats = 0;
          foreach (rd_beats[k]) if (rd_beats[k].burst == fault_burst) beats++;
          burst_arrival.push_back(now + LATENCY + beats);
          if (stop_on_last) error_reports++;
          else report_error(now + LATENCY);
        end else begin
          burst_arrival.push_back(now + LATENCY);
        end
        slots_used++;
      end

      if (keep_valid) begin
        rd_data_valid <= 1'b1;
      end else if ((rd_beats.size() != 0) && (rd_beats[0].burst < burst_arrival.size())
                   && (burst_arrival[rd_beats[0].burst] <= now)
                   && ($urandom_range(
              99
          ) < rd_data_rate)) begin
        rd_data_valid <= 1'b1;
        rd_data       <= beat_payload(rd_beats[0]);
        if (stop_on_last && rd_beats[0].last) stop_due = now;
      end else begin
        rd_data_valid <= 1'b0;
      end

      rd_req_ready <= !rd_busy && ($urandom_range(99) < rd_req_rate);

      // Scheduler stop, held until the result is taken
      if (cmd_valid && cmd_ready && (stop_after >= 0)) stop_due = now + stop_after;
      if (res_valid && res_ready) begin
        stop <= 1'b0;
        stop_due = -1;
      end else if ((stop_due >= 0) && (now >= stop_due)) begin
        stop <= 1'b1;
      end
    end
  end

  assign rd_busy = (rd_beats.size() != 0) || (now < busy_until);

  // ---------------------------------------------------------------------------
  // Write stream: responses 200 cycles after the last beat
  // ---------------------------------------------------------------------------
  typedef struct {
    longint addr;
    int     beats_m1;
    int     sent;
  } wcmd_t;

  wcmd_t  wr_cmds      [$];
  longint resp_due     [$];
  longint resp_end     [$];
  logic   wr_data_pick;
  int     wr_commands;
  int     wr_beats;

  assign wr_data_ready = wr_data_pick && (wr_cmds.size() != 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_cmd_ready  <= 1'b0;
      wr_data_pick  <= 1'b0;
      wr_resp_valid <= 1'b0;
      wr_resp_err   <= 1'b0;
      wr_inflight   <= '0;
      wr_cmds.delete();
      resp_due.delete();
      resp_end.delete();
    end else begin
      automatic int accepted = 0;
      if (wr_cmd_valid && wr_cmd_ready) begin
        automatic wcmd_t entry;
        entry.addr     = wr_cmd.addr;
        entry.beats_m1 = wr_cmd.beats_m1;
        entry.sent     = 0;
        if (wr_cmd.addr[4:0] != 0) error("write command not beat aligned");
        if (int'(wr_cmd.addr[6:5]) + int'(wr_cmd.beats_m1) > 3) error("burst leaves its line");
        if (wr_cmd.job != cmd.job) error("write command of the wrong job");
        wr_cmds.push_back(entry);
        wr_commands++;
        accepted = 1;
      end

      if (wr_data_valid && wr_data_ready) begin
        automatic longint beat_addr = wr_cmds[0].addr + 32 * wr_cmds[0].sent;
        wr_beats++;
        if (wr_data.last != (wr_cmds[0].sent == wr_cmds[0].beats_m1)) error("wrong last flag");
        for (int i = 0; i < 32; i++) begin
          if (wr_data.strb[i]) begin
            automatic longint a = beat_addr + i;
            if ((a < write_low) || (a >= write_high)) begin
              error($sformatf("byte written at %0h outside [%0h, %0h)", a, write_low, write_high));
            end
            if (written.exists(a)) error($sformatf("byte at %0h written twice", a));
            written[a] = 1'b1;
            mem[a]     = wr_data.data[8*i+:8];
          end
        end
        wr_cmds[0].sent++;
        if (wr_data.last) begin
          resp_due.push_back(now + resp_latency);
          resp_end.push_back(beat_addr + 32);
          void'(wr_cmds.pop_front());
        end
      end

      // Responses, one of them failing when a write fault is set
      if ((resp_due.size() != 0) && (resp_due[0] <= now)) begin
        automatic longint end_addr = resp_end.pop_front();
        automatic bit     fail = 1'b0;
        void'(resp_due.pop_front());
        if (!fault_done) begin
          case (fault)
            FAULT_WRITE_FIRST: fail = 1'b1;
            FAULT_WRITE_FLUSH: fail = (last_beat_time >= 0);
            FAULT_WRITE_LAST:  fail = (end_addr >= write_high);
            default:           fail = 1'b0;
          endcase
        end
        if (fail) begin
          fault_done = 1'b1;
          report_error(now);
        end
        wr_resp_valid <= 1'b1;
        wr_resp_err   <= fail;
      end else begin
        wr_resp_valid <= 1'b0;
        wr_resp_err   <= 1'b0;
      end
      wr_inflight  <= wr_inflight + WR_CNT_W'(accepted) - WR_CNT_W'(wr_resp_valid);
      wr_cmd_ready <= ($urandom_range(99) < wr_cmd_rate);
      wr_data_pick <= ($urandom_range(99) < wr_data_rate);
    end
  end

  // ---------------------------------------------------------------------------
  // Port events and the result handshake
  // ---------------------------------------------------------------------------
  // The events are cleared as the lane takes its command, because run_job
  // sets up the next command in the time step of the last result handshake.
  always @(posedge clk) begin
    if (rst_n && cmd_valid && cmd_ready) begin
      first_beat_time = -1;
      last_beat_time  = -1;
      last_offer_time = -1;
      cancel_time     = -1;
      stop_time       = -1;
      res_time        = -1;
      stop_in_command = 1'b0;
      read_open       = 1'b0;
    end else if (rst_n) begin
      if (rd_req_valid && rd_req_ready) read_open = 1'b1;

      // A cancel ends the request, and so does its last beat
      if (rd_cancel) begin
        if (!read_open) error("read cancel without an open request");
        if (cancel_time < 0) cancel_time = now;
        read_open = 1'b0;
      end
      if (rd_data_valid && rd_data_ready) begin
        if (first_beat_time < 0) first_beat_time = now;
        if (rd_data.last) begin
          last_beat_time = now;
          read_open      = 1'b0;
        end
      end
      if (rd_data_valid && rd_data.last && (last_offer_time < 0)) last_offer_time = now;

      if (stop && (stop_time < 0)) stop_time = now;
      if (stop && !cmd_ready && !res_valid) stop_in_command = 1'b1;

      if (res_valid && (res_time < 0)) begin
        res_time = now;
        res_seen = res;
        if (rd_req_valid || read_open) error("result offered with the read request open");
      end
      if (res_valid && (res != res_seen)) error("result changed while offered");
    end
  end

  // Nothing moves between commands or while the result waits
  always @(posedge clk) begin
    if (rst_n && (cmd_ready || res_valid) && (wr_cmd_valid || wr_data_valid || rd_req_valid)) begin
      error("lane traffic while idle");
    end
  end

  // ---------------------------------------------------------------------------
  // One command
  // ---------------------------------------------------------------------------
  typedef struct {
    string  name;
    int     start;
    int     count;
    bit     sc;
    int     l_offset;
    int     out_offset;
    int     limit;
    int     stop_after;
    bit     late_stop;
    fault_e fault;
    bit     verbose;
    bit     quiet;
  } job_t;

  // Cycles from the command's acceptance to the result, the first read
  // cancel and the stop, or -1 for an event that did not happen
  int result_cycles;
  int cancel_cycles;
  int stop_cycles;

  function automatic job_t job(input string name, input int start, input int count, input bit sc);
    job_t j;
    j.name       = name;
    j.start      = start;
    j.count      = count;
    j.sc         = sc;
    j.l_offset   = $urandom_range(63);
    j.out_offset = $urandom_range(127);
    j.limit      = 32'h0100_0000;
    j.stop_after = -1;
    j.late_stop  = 0;
    j.fault      = FAULT_NONE;
    j.verbose    = 0;
    j.quiet      = 0;
    return j;
  endfunction

  // +job=NAME runs only the named command, or the align_sweep or
  // stop_after_overflow group
  string only;
  int    selected;

  function automatic bit wanted(input string name);
    if (only == "" || only == name) begin
      selected++;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // The stop lands at the point of the block that the fault names
  function automatic string fault_point(input job_t j);
    bit before_first = (first_beat_time < 0) || (first_beat_time >= stop_time);
    bit before_last = (last_beat_time < 0) || (last_beat_time >= stop_time);
    if ((j.fault != FAULT_NONE) && (j.fault != FAULT_WRITE_LAST) && !stop_in_command) begin
      return "the stop came after the result";
    end
    case (j.fault)
      FAULT_READ_FIRST: if (!before_first) return "a beat was taken before the stop";
      FAULT_READ_MID, FAULT_WRITE_FIRST:
      if (before_first || !before_last) return "the stop was not between the first and last beat";
      FAULT_READ_LAST: if (stop_time != last_offer_time) return "the stop missed the last beat";
      FAULT_WRITE_FLUSH: if (before_last) return "the stop came before the last beat";
      default: ;
    endcase
    return "";
  endfunction

  task automatic run_job(input job_t j);
    longint    l_addr = L_BASE + j.l_offset;
    longint    out_addr = OUT_BASE + j.out_offset;
    int        model_length;
    longint    accept_time;
    longint    result_time;
    bit        ok = 1;
    int        errors_before = errors;
    string     point;
    code_res_t result;

    result_cycles = 0;
    cancel_cycles = -1;
    stop_cycles   = -1;
    if (!j.quiet && !wanted(j.name)) return;

    // Memory and model
    mem.delete();
    written.delete();
    for (int i = 0; i < j.count; i++) mem[l_addr+i] = 8'(tbc_l_byte(j.start + i));
    model_length = tbc_lane_encode(j.start, j.count, j.sc);
    if (model_length < 0) begin
      $display("FAIL %s: model error", j.name);
      failed++;
      return;
    end
    write_low     = out_addr;
    write_high    = out_addr + ((model_length < j.limit) ? model_length : j.limit);
    rd_requests   = 0;
    rd_cancels    = 0;
    wr_commands   = 0;
    wr_beats      = 0;

    // Faults and stop
    fault         = j.fault;
    fault_burst   = -1;
    fault_done    = 1'b0;
    stop_delay    = $urandom_range(STOP_LATENCY_MAX, STOP_LATENCY_MIN);
    stop_after    = j.stop_after;
    stop_due      = -1;
    stop_on_last  = (j.fault == FAULT_READ_LAST);
    error_reports = 0;
    resp_latency  = (j.fault == FAULT_WRITE_FLUSH) ? FLUSH_LATENCY : LATENCY;

    // Command
    @(posedge clk);
    cmd_valid     <= 1'b1;
    cmd.l_addr    <= ADDR_W'(l_addr);
    cmd.count     <= BLK_W'(j.count);
    cmd.mtf_sc    <= j.sc;
    cmd.out_addr  <= ADDR_W'(out_addr);
    cmd.out_limit <= LEN_W'(j.limit);
    cmd.job       <= JOB_W'($urandom_range(3));
    accept_time = now;
    do begin
      @(posedge clk);
      if (now - accept_time > 1000) begin
        $display("FAIL %s: the lane takes no command", j.name);
        $display("code_lane: %0d passed, %0d failed", passed, failed + 1);
        $finish;
      end
    end while (!cmd_ready);
    accept_time = now;
    cmd_valid <= 1'b0;

    // Result
    while (!res_valid) begin
      @(posedge clk);
      if (now - accept_time > 64 * longint'(j.count) + 400000) begin
        $display("FAIL %s: no result", j.name);
        failed++;
        return;
      end
    end
    result_time = now;
    result      = res;
    while ($urandom_range(99) >= res_rate) @(posedge clk);
    res_ready <= 1'b1;
    @(posedge clk);
    res_ready <= 1'b0;
    fault         = FAULT_NONE;
    stop_after    = -1;
    stop_on_last  = 1'b0;
    result_cycles = int'(result_time - accept_time);
    if (cancel_time >= 0) cancel_cycles = int'(cancel_time - accept_time);
    if (stop_time >= 0) stop_cycles = int'(stop_time - accept_time);

    // Checks
    if (result.cycles != CYCLE_W'(result_cycles)) begin
      $display("FAIL %s: %0d cycles reported, %0d seen", j.name, result.cycles, result_cycles);
      ok = 0;
    end
    if (wr_cmds.size() != 0 || resp_due.size() != 0 || wr_inflight != 0 || rd_busy) begin
      $display("FAIL %s: memory traffic left after the result", j.name);
      ok = 0;
    end
    if ((j.fault != FAULT_NONE) && (error_reports == 0)) begin
      $display("FAIL %s: no error was reported", j.name);
      ok = 0;
    end
    point = fault_point(j);
    if (point != "") begin
      $display("FAIL %s: %s (stop %0d, first beat %0d, last beat %0d, result %0d)", j.name, point,
               stop_time - accept_time, first_beat_time - accept_time,
               last_beat_time - accept_time, res_time - accept_time);
      ok = 0;
    end
    if ((j.stop_after >= 0) && !j.late_stop && !stop_in_command) begin
      $display("FAIL %s: the stop came after the result", j.name);
      ok = 0;
    end

    // A stop seen with the command open ends it stopped. A result offered
    // before the stop stands and must be complete.
    if (stop_in_command) begin
      if (!result.stopped) begin
        $display("FAIL %s: stopped not set", j.name);
        ok = 0;
      end
    end else if (model_length > j.limit) begin
      if (!result.overflow || result.stopped) begin
        $display("FAIL %s: overflow %0d stopped %0d, model length %0d over limit %0d", j.name,
                 result.overflow, result.stopped, model_length, j.limit);
        ok = 0;
      end
    end else begin
      if (result.overflow || result.stopped || (result.length != LEN_W'(model_length))) begin
        $display("FAIL %s: length %0d overflow %0d stopped %0d, model length %0d", j.name,
                 result.length, result.overflow, result.stopped, model_length);
        ok = 0;
      end
      if (written.size() != model_length) begin
        $display("FAIL %s: %0d bytes written, model %0d", j.name, written.size(), model_length);
        ok = 0;
      end
      if ((j.count == 0) && (rd_requests != 0 || wr_commands != 0)) begin
        $display("FAIL %s: memory traffic for an empty quarter", j.name);
        ok = 0;
      end
    end

    // Every byte written is the model's byte at that offset. The statistics
    // resets and the decisions are not visible at the ports, and a reset at
    // another token changes the bytes that follow it.
    for (int i = 0; i < model_length && ok; i++) begin
      longint a = out_addr + i;
      if (written.exists(a) && (mem[a] != 8'(tbc_lane_byte(i)))) begin
        $display("FAIL %s: first bad byte %0d, got %02x, model %02x", j.name, i, mem[a],
                 tbc_lane_byte(i));
        ok = 0;
      end
    end
    if (errors != errors_before) ok = 0;

    if (ok && j.quiet) begin
      return;
    end else if (ok) begin
      passed++;
      if (j.fault != FAULT_NONE || j.stop_after >= 0) begin
        $display("pass %s: %0d symbols, %0d bytes, %0d cycles, %s at cycle %0d%s", j.name, j.count,
                 written.size(), result.cycles,
                 result.stopped ? string'("stopped") : string'("stop after the result"),
                 stop_time - accept_time,
                 (rd_cancels != 0) ? string'(", read cancelled") : string'(""));
      end else begin
        $display("pass %s: %0d symbols, %0d bytes, %0d cycles%s", j.name, j.count, result.length,
                 result.cycles,
                 (tbc_lane_resets() != 0) ? {", model resets after tokens ", model_resets()} : "");
      end
      if (j.verbose && (tbc_lane_decisions() > 0)) begin
        $display(
            "     %s: %0.3f symbols/cycle, %0.3f model decisions/cycle, %0.2f decisions/symbol",
            j.name, real'(j.count) / result_cycles, real'(tbc_lane_decisions()) / result_cycles,
            real'(tbc_lane_decisions()) / j.count);
      end
    end else begin
      failed++;
    end
  endtask

  function automatic string model_resets();
    string text = "";
    for (int i = 0; i < tbc_lane_resets(); i++) begin
      text = {text, (i == 0) ? "" : " ", $sformatf("%0d", tbc_lane_reset_token(i))};
    end
    return text;
  endfunction

  task automatic set_rates(input int rate);
    rd_req_rate  = rate;
    rd_data_rate = rate;
    wr_cmd_rate  = rate;
    wr_data_rate = rate;
    res_rate     = rate;
  endtask

  // ---------------------------------------------------------------------------
  // Test list
  // ---------------------------------------------------------------------------
  initial begin
    int     seed;
    job_t   j;
    int     block;
    int     quarter;
    int     worst;
    longint symbols;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("job=%s", only)) only = "";
    void'($urandom(seed));

    cmd_valid    = 1'b0;
    cmd          = '0;
    res_ready    = 1'b0;
    stop_after   = -1;
    stop_due     = -1;
    resp_latency = LATENCY;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Random quarters under backpressure
    set_rates(60);
    tbc_l_clear();
    tbc_l_append_random(seed, 6000, 256);
    run_job(job("random_plain", 0, 3000, 0));
    run_job(job("random_sc", 3000, 3000, 1));
    tbc_l_clear();
    tbc_l_append_random(seed + 1, 8000, 3);
    run_job(job("alphabet3_plain", 0, 8000, 0));
    run_job(job("alphabet3_sc", 0, 8000, 1));

    // Empty and single-symbol quarters
    run_job(job("count_0", 0, 0, 0));
    run_job(job("count_1_plain", 5, 1, 0));
    run_job(job("count_1_sc", 6, 1, 1));
    run_job(job("count_2", 6, 2, 1));

    // Every output alignment of short substreams, so that the last byte ends
    // beats and lines at every position
    if (wanted("align_sweep")) begin
      automatic int sweep_failed = failed;
      set_rates(100);
      for (int offset = 0; offset < 128; offset++) begin
        j = job($sformatf("align_%0d", offset), 3 * offset % 50, 1 + offset % 3, offset[0]);
        j.out_offset = offset;
        j.quiet = 1;
        run_job(j);
      end
      if (failed == sweep_failed) begin
        passed++;
        $display("pass align_sweep: 128 output offsets");
      end
      set_rates(60);
    end

    // Text and log quarters at order 4
    tbc_l_clear();
    if (tbc_l_append_text(seed, 24000, 4, GEN_LOG) != 0) $display("FAIL log: model error");
    run_job(job("log_plain", 0, 24000, 0));
    run_job(job("log_sc", 0, 24000, 1));

    // Text then random data: the statistics reset fires near the change
    tbc_l_clear();
    void'(tbc_l_append_text(seed + 2, 16384, 4, GEN_TEXT));
    tbc_l_append_random(seed + 3, 6000, 256);
    run_job(job("text_then_random_plain", 0, 22384, 0));
    run_job(job("text_then_random_sc", 0, 22384, 1));

    // All zeros: one run token
    tbc_l_clear();
    tbc_l_append_random(seed, 70000, 1);
    run_job(job("zeros_70000", 0, 70000, 0));

    // Overflow: the limit stops the lane and no byte lands past it
    tbc_l_clear();
    tbc_l_append_random(seed + 4, 4000, 256);
    j       = job("overflow_limit_100", 0, 4000, 0);
    j.limit = 100;
    run_job(j);
    j       = job("overflow_limit_1", 0, 4000, 1);
    j.limit = 1;
    run_job(j);
    j       = job("overflow_one_short", 0, 600, 0);
    j.limit = tbc_lane_encode(0, 600, 0) - 1;
    run_job(j);
    j       = job("limit_exact", 0, 600, 0);
    j.limit = tbc_lane_encode(0, 600, 0);
    run_job(j);

    // Write stream held off until the packer's beat and line queues are full,
    // so that bytes are offered while the packer is not ready
    tbc_l_clear();
    tbc_l_append_random(seed + 6, 3000, 256);
    // The hold is skipped when +job names another command, whose rates it
    // would otherwise change
    if (only == "" || only == "write_held") begin
      fork
        begin
          wr_cmd_rate  = 0;
          wr_data_rate = 0;
          repeat (WRITE_HOLD) @(posedge clk);
          wr_cmd_rate  = 60;
          wr_data_rate = 60;
        end
      join_none
    end
    run_job(job("write_held", 0, 3000, 0));

    // Stops early, mid-stream and late, each followed by a clean command
    j            = job("stop_at_start", 0, 4000, 0);
    j.stop_after = 0;
    run_job(j);
    run_job(job("after_stop_1", 0, 2000, 1));
    j            = job("stop_while_reading", 0, 4000, 1);
    j.stop_after = 150;
    run_job(j);
    j            = job("stop_mid_stream", 0, 4000, 0);
    j.stop_after = 3000;
    run_job(j);
    run_job(job("after_stop_2", 0, 4000, 0));

    // Read and write errors, each stop followed by a clean command
    tbc_l_clear();
    void'(tbc_l_append_text(seed + 7, 6000, 4, GEN_TEXT));
    j       = job("read_error_before_first_beat", 0, 3000, 0);
    j.fault = FAULT_READ_FIRST;
    run_job(j);
    run_job(job("after_read_error_1", 3000, 3000, 1));
    j       = job("read_error_mid_block", 0, 3000, 1);
    j.fault = FAULT_READ_MID;
    run_job(j);
    run_job(job("after_read_error_2", 3000, 3000, 0));
    j       = job("read_error_last_beat", 0, 3000, 0);
    j.fault = FAULT_READ_LAST;
    run_job(j);
    run_job(job("after_read_error_3", 3000, 3000, 1));
    j       = job("write_error_mid_block", 0, 3000, 1);
    j.fault = FAULT_WRITE_FIRST;
    run_job(j);
    run_job(job("after_write_error_1", 3000, 3000, 0));
    j       = job("write_error_in_flush", 0, 3000, 0);
    j.fault = FAULT_WRITE_FLUSH;
    run_job(j);
    run_job(job("after_write_error_2", 3000, 3000, 1));
    j       = job("write_error_last_response", 0, 3000, 1);
    j.fault = FAULT_WRITE_LAST;
    run_job(j);
    run_job(job("after_write_error_3", 3000, 3000, 0));

    // Throughput: the four quarters of a 64 KiB text block at order 4,
    // memory at full rate
    set_rates(100);
    block = 65536;
    tbc_l_clear();
    void'(tbc_l_append_text(seed + 5, block, 4, GEN_TEXT));
    worst   = 0;
    symbols = 0;
    for (quarter = 0; quarter < 4; quarter++) begin
      j = job(
          $sformatf(
              "text_quarter_%0d_%s", quarter, quarter[0] ? string'("sc") : string'("plain")
          ),
          quarter * block / 4,
          block / 4,
          quarter[0]
      );
      j.verbose = 1;
      run_job(j);
      if (result_cycles > worst) worst = result_cycles;
      symbols += block / 4;
    end
    if (worst != 0) begin
      $display(
          "     four lanes on text at order 4: %0.3f input bytes per cycle (%0d bytes, %0d cycles)",
          real'(symbols) / worst, symbols, worst);
    end

    // Stop between an overflow and its result. A run without a stop gives the
    // read cancel, which the lane raises in the first cycle after the
    // overflow, and the result. The stop is then placed at every cycle from
    // the last one before the cancel to the one in which the result is first
    // offered, which must leave that result unchanged. At a limit of 128 the
    // last line is written just before the overflow, so the lane waits for its
    // response and the window is about 190 cycles long. At 1000 it is two.
    if (wanted("stop_after_overflow")) begin
      automatic int limits[2] = '{1000, 128};
      set_rates(100);
      tbc_l_clear();
      tbc_l_append_random(seed + 4, 4000, 256);
      foreach (limits[k]) begin
        automatic int sweep_failed = failed;
        automatic int cancel_at;
        automatic int result_at;
        j            = job($sformatf("overflow_%0d_unstopped", limits[k]), 0, 4000, 0);
        j.l_offset   = 0;
        j.out_offset = 0;
        j.limit      = limits[k];
        j.quiet      = 1;
        run_job(j);
        cancel_at = cancel_cycles;
        result_at = result_cycles;
        if (cancel_at < 0) begin
          $display("FAIL %s: no read cancel after the overflow", j.name);
          failed++;
        end

        for (int cycle = cancel_at - 1; (cancel_at >= 0) && (cycle <= result_at); cycle++) begin
          j.name       = $sformatf("stop_after_overflow_%0d_at_%0d", limits[k], cycle);
          j.stop_after = cycle - 1;
          j.late_stop  = 1;
          run_job(j);
          if (stop_cycles != cycle) begin
            $display("FAIL %s: the stop came at cycle %0d", j.name, stop_cycles);
            failed++;
          end else if (cancel_cycles != cancel_at) begin
            $display("FAIL %s: read cancel at cycle %0d, %0d without the stop", j.name,
                     cancel_cycles, cancel_at);
            failed++;
          end
        end
        if (failed == sweep_failed) begin
          passed++;
          $display("pass stop_after_overflow_%0d: stop at cycles %0d to %0d, result at %0d",
                   limits[k], cancel_at - 1, result_at, result_at);
        end
      end
    end

    if (selected == 0) begin
      $display("FAIL no command named %s", only);
      failed++;
    end
    $display("code_lane: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
