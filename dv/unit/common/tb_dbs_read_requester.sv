// =============================================================================
// tb_dbs_read_requester.sv
// Unit testbench for dbs_read_requester
// =============================================================================

// The reference model and the stream model update in place, so clocked
// processes use blocking assignments for them.
/* verilator lint_off BLKSEQ */

module tb_dbs_read_requester;
  import dbs_pkg::*;

  localparam int CYCLES = 200000;
  localparam int PHASE_CYCLES = 1000;
  localparam int RESET_CYCLES = 16 * PHASE_CYCLES;
  localparam int DRAIN_CYCLES = 300;
  localparam int WATCHDOG = 2000;
  localparam int ARM_LIMIT = 200;
  localparam int MIN_STOPS = 25;
  localparam int MAX_BEATS = 12;

  typedef enum int {
    REQUEST_IDLE,
    REQUEST_WAITING,
    REQUEST_OPEN
  } request_e;

  // State of the request in the cycle a stop begins
  typedef enum int {
    STOP_IDLE,
    STOP_START,
    STOP_WAITING,
    STOP_ACCEPT,
    STOP_FIRST,
    STOP_MIDDLE,
    STOP_LAST,
    STOP_TAIL,
    STOP_KINDS
  } stop_e;

  localparam string STOP_NAMES[STOP_KINDS] = '{
      "idle",
      "with the start",
      "request waiting",
      "request accepted",
      "open, no beat yet",
      "open, between beats",
      "with the last beat",
      "no request, stream still busy"
  };

  logic clk;
  logic rst_n;
  int   cycle;
  int   passed;
  int   failed;

  initial begin
    clk    = 1'b0;
    rst_n  = 1'b0;
    cycle  = 0;
    passed = 0;
    failed = 0;
  end

  always #5 clk = ~clk;

  // A reset in the middle of the traffic now and then
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == 4) rst_n <= 1'b1;
    if (cycle > 4 && cycle < CYCLES && cycle % RESET_CYCLES == RESET_CYCLES - 3) rst_n <= 1'b0;
    if (cycle > 4 && cycle % RESET_CYCLES == 0) rst_n <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Requester
  // ---------------------------------------------------------------------------
  logic    start;
  logic    empty;
  rd_req_t request;
  logic    stop;
  logic    beat_ready;
  logic    beat_load;
  logic    stopping;
  logic    quiet;
  logic    rd_req_valid;
  logic    rd_req_ready;
  rd_req_t rd_request;
  logic    rd_data_valid;
  logic    rd_data_ready;
  logic    rd_data_last;
  logic    rd_cancel;
  logic    rd_busy;

  dbs_read_requester u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_start        (start),
      .i_empty        (empty),
      .i_req          (request),
      .i_stop         (stop),
      .i_beat_ready   (beat_ready),
      .o_beat_load    (beat_load),
      .o_stopping     (stopping),
      .o_quiet        (quiet),
      .o_rd_req_valid (rd_req_valid),
      .i_rd_req_ready (rd_req_ready),
      .o_rd_req       (rd_request),
      .i_rd_data_valid(rd_data_valid),
      .o_rd_data_ready(rd_data_ready),
      .i_rd_data_last (rd_data_last),
      .o_rd_cancel    (rd_cancel),
      .i_rd_busy      (rd_busy)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) begin
        $display("dbs_read_requester cycle %0d: %s", cycle, what);
        $display(
            "  ports: start %0d empty %0d stop %0d beat_ready %0d req_valid %0d req_ready %0d data_valid %0d data_last %0d data_ready %0d load %0d cancel %0d busy %0d stopping %0d quiet %0d",
            start, empty, stop, beat_ready, rd_req_valid, rd_req_ready, rd_data_valid,
            rd_data_last, rd_data_ready, beat_load, rd_cancel, rd_busy, stopping, quiet);
      end
    end
  endtask

  function automatic int beats_of(input rd_req_t region);
    return (int'(region.addr[BEAT_SHIFT-1:0]) + int'(region.len) + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  // ---------------------------------------------------------------------------
  // Settings of the current phase
  // ---------------------------------------------------------------------------
  bit user_like;
  int ready_percent;
  int valid_percent;
  int room_percent;
  int start_percent;
  int empty_percent;
  int stop_per_mille;
  int latency_max;
  int finish_tail_max;
  int cancel_tail_max;

  // Every fourth phase streams with every side always ready. The others draw
  // their rates, and half of them place starts and stops anywhere the port
  // rules allow rather than only where the two users do.
  always @(posedge clk) begin
    if (cycle % PHASE_CYCLES == 0) begin
      if ((cycle / PHASE_CYCLES) % 4 == 0) begin
        user_like       <= 1'b1;
        ready_percent   <= 100;
        valid_percent   <= 100;
        room_percent    <= 100;
        start_percent   <= 100;
        empty_percent   <= 5;
        stop_per_mille  <= 5;
        latency_max     <= 0;
        finish_tail_max <= 0;
        cancel_tail_max <= 4;
      end else begin
        user_like       <= ($urandom_range(1) == 0);
        ready_percent   <= 10 + $urandom_range(90);
        valid_percent   <= 10 + $urandom_range(90);
        room_percent    <= 10 + $urandom_range(90);
        start_percent   <= 5 + $urandom_range(95);
        empty_percent   <= $urandom_range(20);
        stop_per_mille  <= 2 + $urandom_range(60);
        latency_max     <= $urandom_range(8);
        finish_tail_max <= $urandom_range(3);
        cancel_tail_max <= $urandom_range(40);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model of the requester
  // ---------------------------------------------------------------------------
  // The request is waiting from the start to its acceptance, and open from
  // then until its last beat is taken or its cancel is sent.
  request_e model_state;
  rd_req_t  model_request;
  int       model_beats;
  int       model_kept;
  bit       model_loaded;
  bit       model_early_stop;
  bit       model_stopping;
  bit       model_cancel;

  // Read stream: an accepted request is open until its last beat is taken or
  // it is cancelled, and busy lasts a drawn number of cycles beyond that.
  bit       stream_open;
  int       stream_beats;
  int       stream_sent;
  int       stream_gap;
  int       stream_tail;

  // Statistics
  int       stop_count       [STOP_KINDS];
  int       requests;
  int       accepts;
  int       finishes;
  int       cancels;
  int       early_cancels;
  int       early_finishes;
  int       beats;
  int       stalled;
  int       stall_peak;
  int       starts_stopped;
  int       starts_cancel;
  int       starts_busy;
  logic     stop_previous;

  initial begin
    foreach (stop_count[kind]) stop_count[kind] = 0;
    requests       = 0;
    accepts        = 0;
    finishes       = 0;
    cancels        = 0;
    early_cancels  = 0;
    early_finishes = 0;
    beats          = 0;
    stalled        = 0;
    stall_peak     = 0;
    starts_stopped = 0;
    starts_cancel  = 0;
    starts_busy    = 0;
  end

  function automatic stop_e stop_kind(input bit start_now, input bit empty_now, input bit room_now);
    bit load_now;
    load_now = rd_data_valid && (((model_state == REQUEST_OPEN) && room_now) || model_stopping);
    case (model_state)
      REQUEST_WAITING: return rd_req_ready ? STOP_ACCEPT : STOP_WAITING;
      REQUEST_OPEN: begin
        if (load_now && rd_data_last) return STOP_LAST;
        return model_loaded ? STOP_MIDDLE : STOP_FIRST;
      end
      default: begin
        if (start_now && !empty_now) return STOP_START;
        return rd_busy ? STOP_TAIL : STOP_IDLE;
      end
    endcase
  endfunction

  task automatic watchdog(input string what);
    $display("dbs_read_requester watchdog: %s at cycle %0d", what, cycle);
    failed++;
    $display("dbs_read_requester: %0d passed, %0d failed", passed, failed);
    $fatal(1, "dbs_read_requester failed");
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_state    = REQUEST_IDLE;
      model_stopping = 1'b0;
      model_cancel   = 1'b0;
      stream_open    = 1'b0;
      stream_tail    = 0;
      stalled        = 0;
      stop_previous <= 1'b0;
      rd_req_ready  <= 1'b0;
      rd_data_valid <= 1'b0;
      rd_data_last  <= 1'b0;
      rd_busy       <= 1'b0;
    end else begin
      bit expect_ready;
      bit expect_load;
      bit expect_quiet;
      bit last_load;
      bit cancel_next;
      bit stream_busy;

      // Ports against the model
      expect_ready = ((model_state == REQUEST_OPEN) && beat_ready) || model_stopping;
      expect_load  = rd_data_valid && expect_ready;
      expect_quiet = (model_state == REQUEST_IDLE) && !model_cancel && !rd_busy;

      check(rd_req_valid == (model_state == REQUEST_WAITING), $sformatf(
            "request valid %0d in model state %s", rd_req_valid, model_state.name()));
      if (rd_req_valid && (model_state == REQUEST_WAITING)) begin
        check(rd_request == model_request, $sformatf(
              "request %h, expected %h latched at the start", rd_request, model_request));
      end
      check(rd_data_ready == expect_ready, $sformatf(
            "data ready %0d, expected %0d", rd_data_ready, expect_ready));
      check(beat_load == expect_load, $sformatf(
            "beat load %0d, expected %0d", beat_load, expect_load));
      check(stopping == model_stopping, $sformatf(
            "stopping %0d, expected %0d", stopping, model_stopping));
      check(rd_cancel == model_cancel, $sformatf(
            "cancel pulse %0d, expected %0d", rd_cancel, model_cancel));
      check(quiet == expect_quiet, $sformatf("quiet %0d, expected %0d", quiet, expect_quiet));

      // Where each stop begins
      if (stop && !stop_previous) stop_count[stop_kind(start, empty, beat_ready)]++;
      stop_previous <= stop;

      // Model step
      last_load   = expect_load && rd_data_last;
      cancel_next = 1'b0;
      case (model_state)
        REQUEST_WAITING: begin
          if (stop || model_stopping) model_early_stop = 1'b1;
          if (rd_req_ready) model_state = REQUEST_OPEN;
        end
        REQUEST_OPEN: begin
          if (expect_load) model_loaded = 1'b1;
          if (expect_load && !stop && !model_stopping) model_kept++;
          if (last_load) begin
            model_state = REQUEST_IDLE;
            if (model_early_stop) early_finishes++;
            if (!stop && !model_stopping) begin
              check(model_kept == model_beats, $sformatf(
                    "%0d beats handed to the unit, the request has %0d", model_kept, model_beats));
              finishes++;
            end
          end else if (stop || model_stopping) begin
            model_state = REQUEST_IDLE;
            cancel_next = 1'b1;
            if (model_early_stop) early_cancels++;
          end
        end
        default: ;
      endcase
      if (start && !empty) begin
        if (stop || model_stopping) starts_stopped++;
        if (model_cancel) starts_cancel++;
        if (rd_busy) starts_busy++;
        model_state      = REQUEST_WAITING;
        model_request    = request;
        model_beats      = beats_of(request);
        model_kept       = 0;
        model_loaded     = 1'b0;
        model_early_stop = stop;
        requests++;
      end
      model_stopping = stop || (model_stopping && !start);
      model_cancel   = cancel_next;

      // Stream side: a cancel must find its request open, and the final beat
      // may be taken in the cycle of the cancel.
      if (rd_cancel) begin
        check(stream_open, "cancel without an open request on the stream");
        cancels++;
      end
      if (rd_data_valid && rd_data_ready) begin
        stream_sent++;
        beats++;
        if (stream_sent == stream_beats) begin
          stream_open = 1'b0;
          stream_tail = $urandom_range(finish_tail_max);
        end
      end
      if (rd_cancel && stream_open) begin
        stream_open = 1'b0;
        stream_tail = $urandom_range(cancel_tail_max);
      end
      if (rd_req_valid && rd_req_ready) begin
        stream_open  = 1'b1;
        stream_beats = beats_of(rd_request);
        stream_sent  = 0;
        stream_gap   = $urandom_range(latency_max);
        stream_tail  = 0;
        accepts++;
      end

      // Stream outputs of the next cycle
      stream_busy = stream_open || (stream_tail > 0);
      if (stream_tail > 0) stream_tail--;
      rd_busy      <= stream_busy;
      rd_req_ready <= !stream_busy && ($urandom_range(99) < ready_percent);
      if (rd_data_valid && !rd_data_ready && stream_open) begin
        rd_data_valid <= 1'b1;
      end else if (stream_open && (stream_gap == 0) && ($urandom_range(99) < valid_percent)) begin
        rd_data_valid <= 1'b1;
        rd_data_last  <= (stream_sent == stream_beats - 1);
      end else begin
        rd_data_valid <= 1'b0;
        rd_data_last  <= 1'($urandom);
      end
      if (stream_gap > 0) stream_gap--;

      // Cycle watchdog, restarted by quiet and by every transfer
      if ((expect_quiet && quiet) || (rd_req_valid && rd_req_ready) || expect_load || beat_load ||
          rd_cancel) begin
        stalled = 0;
      end else begin
        stalled++;
      end
      if (stalled > stall_peak) stall_peak = stalled;
      if (stalled > WATCHDOG) watchdog($sformatf("%0d cycles without progress", WATCHDOG));
    end
  end

  // ---------------------------------------------------------------------------
  // Unit side
  // ---------------------------------------------------------------------------
  // Decided late in the cycle, so that a stop can be placed against the
  // request state and the stream outputs of the same cycle.
  bit    stop_armed;
  stop_e stop_target;
  int    stop_waited;
  bit    stop_hold;
  int    stop_left;

  initial begin
    start      = 1'b0;
    empty      = 1'b0;
    request    = '0;
    stop       = 1'b0;
    beat_ready = 1'b0;
    stop_armed = 1'b0;
  end

  always @(negedge clk) begin
    if (!rst_n || cycle >= CYCLES) begin
      start      <= 1'b0;
      stop       <= 1'b0;
      beat_ready <= 1'b1;
      stop_armed = 1'b0;
    end else begin
      rd_req_t next_request;
      bit      next_empty;
      bit      next_start;
      bit      next_room;
      bit      next_stop;
      bit      may_start;
      stop_e   next_kind;
      int      offset;

      // Region, drawn every cycle and latched only on a start
      next_request.addr = ADDR_W'({$urandom, $urandom});
      next_request.job  = JOB_W'($urandom);
      offset            = int'(next_request.addr[BEAT_SHIFT-1:0]);
      if ($urandom_range(99) < empty_percent) begin
        next_request.len = '0;
      end else if ($urandom_range(2) == 0) begin
        next_request.len = LEN_W'(1 + $urandom_range(BEAT_BYTES - 1 - offset));
      end else begin
        next_request.len = LEN_W'(1 + $urandom_range(MAX_BEATS * BEAT_BYTES - 1));
      end
      next_empty = (next_request.len == '0);

      // The users start only without a request in hand, and after a stop
      // only once the requester is quiet and the stop has been released.
      may_start = (model_state == REQUEST_IDLE) &&
          (!user_like || (!stop && (!model_stopping || quiet)));
      next_start = may_start &&
          (($urandom_range(99) < start_percent) || (stop_armed && stop_target == STOP_START));
      next_room = ($urandom_range(99) < room_percent) || (stop_armed && stop_target == STOP_LAST);

      // Stop episodes: armed with a target state, raised when the target is
      // met, then held until quiet or for a few cycles
      next_stop = stop;
      if (stop) begin
        if (stop_hold) begin
          if (quiet) begin
            if (stop_left == 0) next_stop = 1'b0;
            else stop_left--;
          end
        end else begin
          if (stop_left == 0) next_stop = 1'b0;
          else stop_left--;
        end
      end else if (stop_armed) begin
        stop_waited++;
        next_kind = stop_kind(next_start, next_empty, next_room);
        if (next_kind == stop_target || stop_waited > ARM_LIMIT) begin
          next_stop  = 1'b1;
          stop_armed = 1'b0;
          stop_hold  = user_like || ($urandom_range(1) == 0);
          stop_left  = $urandom_range(3);
        end
      end else if ($urandom_range(999) < stop_per_mille) begin
        stop_armed  = 1'b1;
        stop_waited = 0;
        stop_target = stop_e'($urandom_range(STOP_KINDS - 1));
      end

      request    <= next_request;
      empty      <= next_empty;
      start      <= next_start;
      beat_ready <= next_room;
      stop       <= next_stop;
    end
  end

  // ---------------------------------------------------------------------------
  // Port assertions
  // ---------------------------------------------------------------------------
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_req_valid && !rd_req_ready) |=> (rd_req_valid && $stable(
      rd_request
  )));

  a_request_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!rd_req_valid && !(start && !empty)) |=> !rd_req_valid);

  a_cancel_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rd_cancel |=> !rd_cancel);

  a_cancel_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) rd_cancel |-> (stopping && !rd_req_valid));

  a_load_is_transfer :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_load == (rd_data_valid && rd_data_ready));

  a_ready_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_data_ready && !stopping) |-> beat_ready);

  a_drop_while_stopping :
  assert property (@(posedge clk) disable iff (!rst_n) stopping |-> rd_data_ready);

  a_stopping_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) (!stopping && !stop) |=> !stopping);

  a_quiet_means_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet |-> (!rd_req_valid && !rd_cancel && !rd_busy));

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  initial begin
    wait (cycle == CYCLES + DRAIN_CYCLES);
    check(quiet && (model_state == REQUEST_IDLE), "not quiet after the drain");
    for (int kind = 0; kind < STOP_KINDS; kind++) begin
      $display("  stops %-32s %0d", STOP_NAMES[kind], stop_count[kind]);
      check(stop_count[kind] >= MIN_STOPS, $sformatf(
            "%0d stops %s, at least %0d needed", stop_count[kind], STOP_NAMES[kind], MIN_STOPS));
    end
    $display("  %0d requests, %0d accepted, %0d finished, %0d cancelled, %0d beats", requests,
             accepts, finishes, cancels, beats);
    $display("  stopped before acceptance: %0d cancelled, %0d ended by their last beat",
             early_cancels, early_finishes);
    $display("  longest stretch without progress: %0d cycles", stall_peak);
    check(early_cancels >= MIN_STOPS, $sformatf(
          "%0d cancels of requests stopped before acceptance", early_cancels));
    check(early_finishes >= MIN_STOPS, $sformatf(
          "%0d requests stopped before acceptance ended by their last beat", early_finishes));
    $display("  starts during a stop %0d, with a cancel %0d, while the stream is busy %0d",
             starts_stopped, starts_cancel, starts_busy);
    check(starts_stopped >= MIN_STOPS && starts_cancel >= MIN_STOPS && starts_busy >= MIN_STOPS,
          "too few starts during a stop, with a cancel or while the stream is busy");
    $display("dbs_read_requester: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "dbs_read_requester failed");
    $finish;
  end

endmodule
