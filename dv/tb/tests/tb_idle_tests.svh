// =============================================================================
// tb_idle_tests.svh
// Error registers and FATAL against the rise of IDLE
// =============================================================================

localparam int IDLE_CASE_COMPLETION = 0;
localparam int IDLE_CASE_FETCH = 1;

// Offsets searched for the rise, reads checked after it, and cycle limits
localparam int IDLE_SPAN = 24;
localparam int IDLE_AFTER = 3;
localparam longint unsigned IDLE_EVENT_LIMIT = 20_000;
localparam longint unsigned IDLE_SETTLE_LIMIT = 20_000;

// -----------------------------------------------------------------------------
// Ring responses of instance 0
// -----------------------------------------------------------------------------
int              idle_kind = IDLE_CASE_COMPLETION;
longint unsigned idle_event_count = 0;
longint unsigned idle_event_cycle = 0;

// The B of a completion write, or the last R beat of a descriptor fetch
function automatic bit idle_event(input int kind);
  if (kind == IDLE_CASE_COMPLETION)
    return m_bvalid[0] && m_bready[0] && int'(m_bid[0]) == ID_COMPLETION;
  return m_rvalid[0] && m_rready[0] && m_rlast[0] && int'(m_rid[0]) == ID_DESCRIPTOR;
endfunction

function automatic logic [1:0] idle_event_resp(input int kind);
  return (kind == IDLE_CASE_COMPLETION) ? m_bresp[0] : m_rresp[0];
endfunction

/* verilator lint_off BLKSEQ */
always @(posedge clk) begin
  if (rst_n[0] && idle_event(idle_kind)) begin
    idle_event_cycle = cycle;
    idle_event_count++;
  end
end
/* verilator lint_on BLKSEQ */

// -----------------------------------------------------------------------------
// One run from reset
// -----------------------------------------------------------------------------
// The engine is reset with its fabric port, set up and given the job, and one
// read of addr is aimed at the cycle offset cycles after the ring response.
// The register writes go out with no random delay and the memory answers in
// order, so every run repeats the same cycles from the response on.
task automatic idle_run(input int kind, inout job_t job, input logic [11:0] addr,
                        input int offset, output logic [31:0] data, output bit timed);
  longint unsigned entry;
  longint unsigned mark;
  longint unsigned start;
  longint unsigned response;
  logic [1:0] resp;
  logic [1:0] expected_resp;
  bit seen;
  bit idle;

  timed = 1'b0;
  data  = '0;
  reset_engine(0, 1'b1, 8);
  engine_init(0, 0);

  // Job and error range. The job is held so that the bus monitors know it,
  // and a new tag keeps it apart from the runs before.
  idle_kind = kind;
  job.tag   = next_tag++;
  held_jobs.delete();
  post_job(job);
  held_jobs.push_back(job);
  if (kind == IDLE_CASE_COMPLETION) begin
    entry = cq_base(0) + 64'(job.index % RING_ENTRIES) * CMPL_BYTES;
    u_mem.add_error_range(0, 1'b1, entry, entry + CMPL_BYTES - 1, RESP_SLVERR);
    expected_resp = RESP_SLVERR;
  end else begin
    u_mem.add_error_range(0, 1'b0, dq_base(0), dq_base(0) + RING_ENTRIES * DESC_BYTES - 1,
                          RESP_DECERR);
    expected_resp = RESP_DECERR;
  end
  mark = idle_event_count;
  ring_doorbell(0);
  if (idle_event_count != mark) begin
    fail($sformatf("offset %0d: ring response came before the doorbell write ended", offset));
    return;
  end

  // Ring response
  start = cycle;
  seen  = 1'b0;
  while (!seen && cycle - start < IDLE_EVENT_LIMIT) begin
    @(posedge clk);
    seen = idle_event(kind);
  end
  if (!seen) begin
    fail($sformatf("offset %0d: no ring response within %0d cycles", offset, IDLE_EVENT_LIMIT));
    return;
  end
  response = cycle;
  resp     = idle_event_resp(kind);

  // Timed read, raised at the next falling edge and held back offset - 1 cycles
  lite_access('{1'b0, 12'h0, 32'h0, 0, 1'b1, addr, offset - 1}, data);

  check(resp == expected_resp, $sformatf(
        "offset %0d: ring response %0d at cycle %0d, expected %0d",
        offset,
        resp,
        response,
        expected_resp
        ));
  check(idle_event_cycle == response, $sformatf(
        "offset %0d: ring response seen at cycle %0d, stamped at cycle %0d",
        offset,
        response,
        idle_event_cycle
        ));
  timed = lite_ar_cycle == response + 64'(offset);
  check(timed, $sformatf(
        "read of 0x%03h accepted at cycle %0d, %0d cycles after the ring response at cycle %0d, aimed at %0d",
        addr,
        lite_ar_cycle,
        longint'(lite_ar_cycle) - longint'(response),
        response,
        offset
        ));

  // Settle before the next reset
  wait_reg(0, REG_STATUS, 32'd1 << STATUS_IDLE, 32'd1 << STATUS_IDLE, IDLE_SETTLE_LIMIT, $sformatf(
           "offset %0d: STATUS after FATAL", offset), idle);
  if (idle)
    check(u_mem.idle(0), $sformatf(
          "offset %0d: IDLE read 1 with %0d reads and %0d writes in flight",
          offset,
          u_mem.reads_in_flight(
              0
          ),
          u_mem.writes_in_flight(
              0
          )
          ));
  u_mem.clear_errors(0);
endtask

// -----------------------------------------------------------------------------
// One case
// -----------------------------------------------------------------------------
// STATUS is read at each offset from the ring response until IDLE reads 1,
// then ERR_INFO at every offset up to a few cycles past that rise and
// ERR_ADDR_LO at the rise. Offset 1 is the earliest read that can be aimed
// after the response is seen, so a rise must be found after it.
task automatic idle_case(input int kind, input string what, output bit ok);
  job_t job;
  logic [31:0] data;
  logic [31:0] expected_info;
  longint unsigned expected_addr;
  int rise;
  int last;
  int shown;
  bit timed;
  bit match;

  ok  = 1'b0;
  job = new_job(0, 0, random_range(1, 8), 0, coin());
  if (kind == IDLE_CASE_COMPLETION) begin
    expected_info = (32'd1 << ERR_INFO_VALID) | (32'd1 << ERR_INFO_RING) |
        (32'd1 << ERR_INFO_WRITE) | 32'(RESP_SLVERR);
    expected_addr = cq_base(0) & ~longint'(31);
  end else begin
    expected_info = (32'd1 << ERR_INFO_VALID) | (32'd1 << ERR_INFO_RING) | 32'(RESP_DECERR);
    expected_addr = dq_base(0) & ~longint'(31);
  end

  // Rise of IDLE
  rise = 0;
  last = IDLE_SPAN;
  for (int d = 1; d <= last; d++) begin
    idle_run(kind, job, REG_STATUS, d, data, timed);
    if (!timed) return;
    if (data[STATUS_IDLE]) begin
      check(data[STATUS_FATAL], $sformatf(
            "%s: STATUS 0x%02h at offset %0d, IDLE without FATAL", what, data[3:0], d));
      if (rise == 0) begin
        rise = d;
        last = d + IDLE_AFTER;
      end
    end else begin
      check(rise == 0, $sformatf(
            "%s: STATUS 0x%02h at offset %0d, IDLE fell after it rose at offset %0d",
            what,
            data[3:0],
            d,
            rise
            ));
    end
    if (rise == 1) begin
      fail($sformatf(
           "%s: IDLE already 1 in the first cycle after the ring response (STATUS 0x%02h), so its rise cannot be placed",
           what,
           data[3:0]
           ));
      return;
    end
  end
  if (rise == 0) begin
    fail($sformatf(
         "%s: IDLE still 0 at offset %0d from the ring response (STATUS 0x%02h)",
         what,
         IDLE_SPAN,
         data[3:0]
         ));
    return;
  end

  // ERR_INFO from the response to past the rise
  shown = 0;
  for (int d = 1; d <= rise + IDLE_AFTER; d++) begin
    idle_run(kind, job, REG_ERR_INFO, d, data, timed);
    if (!timed) return;
    match = data == expected_info;
    if (match && shown == 0) shown = d;
    if (d >= rise)
      check(match, $sformatf(
            "%s: ERR_INFO 0x%08h at offset %0d with IDLE 1 from offset %0d, expected 0x%08h",
            what,
            data,
            d,
            rise,
            expected_info
            ));
  end

  // ERR_ADDR at the rise
  idle_run(kind, job, REG_ERR_ADDR_LO, rise, data, timed);
  if (!timed) return;
  check(data == expected_addr[31:0], $sformatf(
        "%s: ERR_ADDR_LO 0x%08h at offset %0d with IDLE 1, expected 0x%08h",
        what,
        data,
        rise,
        expected_addr[31:0]
        ));

  note($sformatf(
       "%s: IDLE rose %0d cycles after the ring response, ERR_INFO showed the error from %0d",
       what,
       rise,
       shown
       ));
  ok = 1'b1;
endtask

// -----------------------------------------------------------------------------
// idle_error_order: ERR registers and FATAL written by the time IDLE rises
// -----------------------------------------------------------------------------
// A completion write with SLVERR and a descriptor fetch with DECERR, each with
// nothing else in the engine. Reads aimed at single cycles after the ring
// response must find ERR_INFO, ERR_ADDR_LO and STATUS.FATAL written in the
// cycle in which IDLE first reads 1 and after it.
task automatic test_idle_error_order();
  bit ok;
  bit idle;

  set_axil_delay(0);
  u_mem.set_reorder(0, 1'b0);
  u_mem.set_latency(0, 60, 40);

  idle_case(IDLE_CASE_COMPLETION, "completion write error", ok);
  if (ok) idle_case(IDLE_CASE_FETCH, "descriptor fetch error", ok);

  // Reset of the engine alone, then a good job
  wait_reg(0, REG_STATUS, 32'd1 << STATUS_IDLE, 32'd1 << STATUS_IDLE, IDLE_SETTLE_LIMIT,
           "STATUS before the restart", idle);
  idle = idle && u_mem.idle(0);
  u_mem.set_reorder(0, 1'b1);
  u_mem.set_latency(0, 200, 200);
  set_axil_delay(2);
  restart_after_fatal(idle);
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
function automatic bit known_idle_test(input string name);
  return name == "idle_error_order";
endfunction

initial begin
  wait (test_go);
  if (test_name == "idle_error_order") begin
    test_idle_error_order();
    test_done = 1'b1;
  end
end
