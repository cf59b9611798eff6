// =============================================================================
// tb_top.sv
// Top-level testbench harness for dbs_top
// =============================================================================

`timescale 1ns / 1ps

module tb_top;

  // Register reads return whole words of which the tests use fields, and
  // instance numbers are int arguments that index arrays of INST entries
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int INST = 2;
  localparam int ADDR_W = 48;
  localparam longint unsigned ADDR_TOP = 64'd1 << ADDR_W;
  localparam int ID_W = 4;
  localparam real HALF_PERIOD = 1.389;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  import dbs_tb_regs_pkg::*;

  // Completion status codes
  localparam int ST_OK = 0;
  localparam int ST_INVALID = 1;
  localparam int ST_MEM_ERROR = 2;
  localparam int ST_OVERFLOW = 3;
  localparam int ST_ABORTED = 4;

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;

  // ---------------------------------------------------------------------------
  // Memory map of the testbench
  // ---------------------------------------------------------------------------
  localparam longint unsigned RING_BASE = 64'h0000_0010_0000;
  localparam longint unsigned RING_STRIDE = 64'h0000_0001_0000;
  localparam longint unsigned SCRATCH_AREA = 64'h0001_0000_0000;
  localparam longint unsigned SCRATCH_STEP = 64'h0000_8000_0000;
  localparam longint unsigned HEAP_BASE = 64'h0000_4000_0000;
  localparam longint unsigned GUARD = 64'd4096;
  localparam int DESC_BYTES = 32;
  localparam int CMPL_BYTES = 16;
  localparam int RING_ENTRIES = 64;

  // Input kinds
  localparam int FILL_RANDOM = 0;
  localparam int FILL_CONSTANT = 1;
  localparam int FILL_RAMP = 2;
  localparam int FILL_PERIODIC = 3;
  localparam int FILL_TEXT = 4;
  localparam int FILL_LOG = 5;

  // ---------------------------------------------------------------------------
  // Clock, reset and cycle count
  // ---------------------------------------------------------------------------
  logic                       clk;
  logic            [INST-1:0] rst_n = '0;
  logic            [INST-1:0] mem_rst_n = '0;
  longint unsigned            cycle;

  // The second engine runs only under +two. Otherwise it is reset with its
  // clock running, and its clock stops as reset ends, so it costs no
  // simulation time and one build serves every test.
  int                         engines;
  logic            [INST-1:0] engine_on;
  logic            [INST-1:0] clk_on = '1;
  logic            [INST-1:0] engine_clk;

  assign engine_clk = {INST{clk}} & clk_on;

  initial begin
    clk   = 1'b0;
    cycle = 0;
  end

  always #(HALF_PERIOD) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Buses
  // ---------------------------------------------------------------------------
  logic [INST-1:0]             s_awvalid;
  logic [INST-1:0]             s_awready;
  logic [INST-1:0][      11:0] s_awaddr;
  logic [INST-1:0][       2:0] s_awprot;
  logic [INST-1:0]             s_wvalid;
  logic [INST-1:0]             s_wready;
  logic [INST-1:0][      31:0] s_wdata;
  logic [INST-1:0][       3:0] s_wstrb;
  logic [INST-1:0]             s_bvalid;
  logic [INST-1:0]             s_bready;
  logic [INST-1:0][       1:0] s_bresp;
  logic [INST-1:0]             s_arvalid;
  logic [INST-1:0]             s_arready;
  logic [INST-1:0][      11:0] s_araddr;
  logic [INST-1:0][       2:0] s_arprot;
  logic [INST-1:0]             s_rvalid;
  logic [INST-1:0]             s_rready;
  logic [INST-1:0][      31:0] s_rdata;
  logic [INST-1:0][       1:0] s_rresp;

  logic [INST-1:0]             m_awvalid;
  logic [INST-1:0]             m_awready;
  logic [INST-1:0][  ID_W-1:0] m_awid;
  logic [INST-1:0][ADDR_W-1:0] m_awaddr;
  logic [INST-1:0][       7:0] m_awlen;
  logic [INST-1:0][       2:0] m_awsize;
  logic [INST-1:0][       1:0] m_awburst;
  logic [INST-1:0]             m_awlock;
  logic [INST-1:0][       3:0] m_awcache;
  logic [INST-1:0][       2:0] m_awprot;
  logic [INST-1:0][       3:0] m_awqos;
  logic [INST-1:0]             m_wvalid;
  logic [INST-1:0]             m_wready;
  logic [INST-1:0][     255:0] m_wdata;
  logic [INST-1:0][      31:0] m_wstrb;
  logic [INST-1:0]             m_wlast;
  logic [INST-1:0]             m_bvalid;
  logic [INST-1:0]             m_bready;
  logic [INST-1:0][  ID_W-1:0] m_bid;
  logic [INST-1:0][       1:0] m_bresp;
  logic [INST-1:0]             m_arvalid;
  logic [INST-1:0]             m_arready;
  logic [INST-1:0][  ID_W-1:0] m_arid;
  logic [INST-1:0][ADDR_W-1:0] m_araddr;
  logic [INST-1:0][       7:0] m_arlen;
  logic [INST-1:0][       2:0] m_arsize;
  logic [INST-1:0][       1:0] m_arburst;
  logic [INST-1:0]             m_arlock;
  logic [INST-1:0][       3:0] m_arcache;
  logic [INST-1:0][       2:0] m_arprot;
  logic [INST-1:0][       3:0] m_arqos;
  logic [INST-1:0]             m_rvalid;
  logic [INST-1:0]             m_rready;
  logic [INST-1:0][  ID_W-1:0] m_rid;
  logic [INST-1:0][     255:0] m_rdata;
  logic [INST-1:0][       1:0] m_rresp;
  logic [INST-1:0]             m_rlast;
  logic [INST-1:0]             irq;

  // ---------------------------------------------------------------------------
  // Engines and register masters
  // ---------------------------------------------------------------------------
  for (genvar g = 0; g < INST; g++) begin : g_inst
    dbs_top #(
        .ADDR_W(ADDR_W),
        .ID_W  (ID_W)
    ) u_dut (
        .i_clk           (engine_clk[g]),
        .i_rst_n         (rst_n[g]),
        .i_s_axil_awvalid(s_awvalid[g]),
        .o_s_axil_awready(s_awready[g]),
        .i_s_axil_awaddr (s_awaddr[g]),
        .i_s_axil_awprot (s_awprot[g]),
        .i_s_axil_wvalid (s_wvalid[g]),
        .o_s_axil_wready (s_wready[g]),
        .i_s_axil_wdata  (s_wdata[g]),
        .i_s_axil_wstrb  (s_wstrb[g]),
        .o_s_axil_bvalid (s_bvalid[g]),
        .i_s_axil_bready (s_bready[g]),
        .o_s_axil_bresp  (s_bresp[g]),
        .i_s_axil_arvalid(s_arvalid[g]),
        .o_s_axil_arready(s_arready[g]),
        .i_s_axil_araddr (s_araddr[g]),
        .i_s_axil_arprot (s_arprot[g]),
        .o_s_axil_rvalid (s_rvalid[g]),
        .i_s_axil_rready (s_rready[g]),
        .o_s_axil_rdata  (s_rdata[g]),
        .o_s_axil_rresp  (s_rresp[g]),
        .o_m_axi_awvalid (m_awvalid[g]),
        .i_m_axi_awready (m_awready[g]),
        .o_m_axi_awid    (m_awid[g]),
        .o_m_axi_awaddr  (m_awaddr[g]),
        .o_m_axi_awlen   (m_awlen[g]),
        .o_m_axi_awsize  (m_awsize[g]),
        .o_m_axi_awburst (m_awburst[g]),
        .o_m_axi_awlock  (m_awlock[g]),
        .o_m_axi_awcache (m_awcache[g]),
        .o_m_axi_awprot  (m_awprot[g]),
        .o_m_axi_awqos   (m_awqos[g]),
        .o_m_axi_wvalid  (m_wvalid[g]),
        .i_m_axi_wready  (m_wready[g]),
        .o_m_axi_wdata   (m_wdata[g]),
        .o_m_axi_wstrb   (m_wstrb[g]),
        .o_m_axi_wlast   (m_wlast[g]),
        .i_m_axi_bvalid  (m_bvalid[g]),
        .o_m_axi_bready  (m_bready[g]),
        .i_m_axi_bid     (m_bid[g]),
        .i_m_axi_bresp   (m_bresp[g]),
        .o_m_axi_arvalid (m_arvalid[g]),
        .i_m_axi_arready (m_arready[g]),
        .o_m_axi_arid    (m_arid[g]),
        .o_m_axi_araddr  (m_araddr[g]),
        .o_m_axi_arlen   (m_arlen[g]),
        .o_m_axi_arsize  (m_arsize[g]),
        .o_m_axi_arburst (m_arburst[g]),
        .o_m_axi_arlock  (m_arlock[g]),
        .o_m_axi_arcache (m_arcache[g]),
        .o_m_axi_arprot  (m_arprot[g]),
        .o_m_axi_arqos   (m_arqos[g]),
        .i_m_axi_rvalid  (m_rvalid[g]),
        .o_m_axi_rready  (m_rready[g]),
        .i_m_axi_rid     (m_rid[g]),
        .i_m_axi_rdata   (m_rdata[g]),
        .i_m_axi_rresp   (m_rresp[g]),
        .i_m_axi_rlast   (m_rlast[g]),
        .o_irq           (irq[g])
    );

    dbs_axil_master #(
        .ADDR_W(12),
        .SEED  (32'h0bad_5eed + g)
    ) u_axil (
        .i_clk    (clk),
        .i_rst_n  (rst_n[g]),
        .o_awvalid(s_awvalid[g]),
        .i_awready(s_awready[g]),
        .o_awaddr (s_awaddr[g]),
        .o_awprot (s_awprot[g]),
        .o_wvalid (s_wvalid[g]),
        .i_wready (s_wready[g]),
        .o_wdata  (s_wdata[g]),
        .o_wstrb  (s_wstrb[g]),
        .i_bvalid (s_bvalid[g]),
        .o_bready (s_bready[g]),
        .i_bresp  (s_bresp[g]),
        .o_arvalid(s_arvalid[g]),
        .i_arready(s_arready[g]),
        .o_araddr (s_araddr[g]),
        .o_arprot (s_arprot[g]),
        .i_rvalid (s_rvalid[g]),
        .o_rready (s_rready[g]),
        .i_rdata  (s_rdata[g]),
        .i_rresp  (s_rresp[g])
    );
  end

  // ---------------------------------------------------------------------------
  // Shared memory
  // ---------------------------------------------------------------------------
  dbs_axi_mem #(
      .PORTS (INST),
      .ADDR_W(ADDR_W),
      .ID_W  (ID_W),
      .SEED  (32'h5eed_0001)
  ) u_mem (
      .i_clk    (clk),
      .i_rst_n  (mem_rst_n),
      .i_arvalid(m_arvalid),
      .o_arready(m_arready),
      .i_arid   (m_arid),
      .i_araddr (m_araddr),
      .i_arlen  (m_arlen),
      .i_arsize (m_arsize),
      .i_arburst(m_arburst),
      .o_rvalid (m_rvalid),
      .i_rready (m_rready),
      .o_rid    (m_rid),
      .o_rdata  (m_rdata),
      .o_rresp  (m_rresp),
      .o_rlast  (m_rlast),
      .i_awvalid(m_awvalid),
      .o_awready(m_awready),
      .i_awid   (m_awid),
      .i_awaddr (m_awaddr),
      .i_awlen  (m_awlen),
      .i_awsize (m_awsize),
      .i_awburst(m_awburst),
      .i_wvalid (m_wvalid),
      .o_wready (m_wready),
      .i_wdata  (m_wdata),
      .i_wstrb  (m_wstrb),
      .i_wlast  (m_wlast),
      .o_bvalid (m_bvalid),
      .i_bready (m_bready),
      .o_bid    (m_bid),
      .o_bresp  (m_bresp)
  );

  // ---------------------------------------------------------------------------
  // Model and checks in C
  // ---------------------------------------------------------------------------
  `include "dbs_model_dpi.svh"

  import "DPI-C" function int tb_check_transform(
    input chandle handle,
    input longint unsigned src,
    input int unsigned n,
    input int k,
    input longint unsigned lbuf,
    input int unsigned primary,
    output int unsigned bad_slot,
    output int unsigned detail
  );

  import "DPI-C" function int tb_fill(
    input chandle handle,
    input chandle model_handle,
    input longint unsigned addr,
    input longint unsigned len,
    input int kind,
    input int unsigned fill_seed
  );
  import "DPI-C" function void tb_write_descriptor(
    input chandle handle,
    input longint unsigned entry,
    input longint unsigned src,
    input longint unsigned dst,
    input int unsigned length,
    input int unsigned capacity,
    input int order,
    input int code,
    input int flags,
    input int unsigned tag
  );
  import "DPI-C" function void tb_marks_clear();
  import "DPI-C" function int tb_marks_add(input longint unsigned mark);
  import "DPI-C" function longint unsigned tb_marks_check(
    input chandle handle,
    input longint unsigned base,
    input longint unsigned size,
    output longint unsigned first_bad,
    output int unsigned first_count,
    output int unsigned first_expected
  );

  chandle model;

  initial model = dbs_model_dpi_new();

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  typedef struct {
    int              inst;
    int              index;
    longint unsigned src;
    longint unsigned dst;
    int unsigned     length;
    int unsigned     capacity;
    int              order;
    int              code;
    bit              second_chance;
    bit              irq;
    int unsigned     tag;
    int              allowed;
    bit              check_sort;
    int unsigned     number;
    int unsigned     epoch;
  } job_t;

  typedef struct {
    int unsigned tag;
    int          status;
    int unsigned length;
    int          index;
  } cmpl_t;

  typedef struct {
    int unsigned n;
    int          order;
    int          slot;
  } block_t;

  string           test_name;
  int unsigned     seed;
  int unsigned     rng_state;
  int              errors;
  string           first_error;
  longint unsigned watchdog_limit;
  longint unsigned last_kick;
  longint unsigned heap_next;
  int unsigned     next_tag;
  bit              verbose;
  bit              test_go = 1'b0;
  bit              test_done = 1'b0;

  // Per instance
  int unsigned     dq_prod          [INST];
  int unsigned     cq_cons          [INST];
  int              scratch_code     [INST];
  longint unsigned scratch_addr     [INST];
  longint unsigned block_seq        [INST];
  bit              slot_known       [INST];
  bit              counts_known     [INST];
  job_t            pending          [INST] [$];
  int unsigned     submitted        [INST];
  int unsigned     completed        [INST];
  int unsigned     epoch            [INST];
  cmpl_t           last_completion  [INST];
  block_t          sorted_blocks    [INST] [$];
  int unsigned     last_sort_cycles [INST];
  int unsigned     last_code_cycles [INST];

  // ---------------------------------------------------------------------------
  // Checkers
  // ---------------------------------------------------------------------------
  bind dbs_top dbs_axi_checker #(
      .ADDR_W    (ADDR_W),
      .ID_W      (ID_W),
      .MAX_RD_OUT(16),
      .MAX_WR_OUT(64)
  ) u_axi_checker (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_awvalid(o_m_axi_awvalid),
      .i_awready(i_m_axi_awready),
      .i_awid   (o_m_axi_awid),
      .i_awaddr (o_m_axi_awaddr),
      .i_awlen  (o_m_axi_awlen),
      .i_awsize (o_m_axi_awsize),
      .i_awburst(o_m_axi_awburst),
      .i_awlock (o_m_axi_awlock),
      .i_awcache(o_m_axi_awcache),
      .i_awprot (o_m_axi_awprot),
      .i_awqos  (o_m_axi_awqos),
      .i_wvalid (o_m_axi_wvalid),
      .i_wready (i_m_axi_wready),
      .i_wdata  (o_m_axi_wdata),
      .i_wstrb  (o_m_axi_wstrb),
      .i_wlast  (o_m_axi_wlast),
      .i_bvalid (i_m_axi_bvalid),
      .i_bready (o_m_axi_bready),
      .i_bid    (i_m_axi_bid),
      .i_bresp  (i_m_axi_bresp),
      .i_arvalid(o_m_axi_arvalid),
      .i_arready(i_m_axi_arready),
      .i_arid   (o_m_axi_arid),
      .i_araddr (o_m_axi_araddr),
      .i_arlen  (o_m_axi_arlen),
      .i_arsize (o_m_axi_arsize),
      .i_arburst(o_m_axi_arburst),
      .i_arlock (o_m_axi_arlock),
      .i_arcache(o_m_axi_arcache),
      .i_arprot (o_m_axi_arprot),
      .i_arqos  (o_m_axi_arqos),
      .i_rvalid (i_m_axi_rvalid),
      .i_rready (o_m_axi_rready),
      .i_rid    (i_m_axi_rid),
      .i_rdata  (i_m_axi_rdata),
      .i_rresp  (i_m_axi_rresp),
      .i_rlast  (i_m_axi_rlast)
  );

  bind dbs_top dbs_axil_checker #(
      .ADDR_W    (12),
      .MEM_ADDR_W(ADDR_W)
  ) u_axil_checker (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_awvalid(i_s_axil_awvalid),
      .i_awready(o_s_axil_awready),
      .i_awaddr (i_s_axil_awaddr),
      .i_awprot (i_s_axil_awprot),
      .i_wvalid (i_s_axil_wvalid),
      .i_wready (o_s_axil_wready),
      .i_wdata  (i_s_axil_wdata),
      .i_wstrb  (i_s_axil_wstrb),
      .i_bvalid (o_s_axil_bvalid),
      .i_bready (i_s_axil_bready),
      .i_bresp  (o_s_axil_bresp),
      .i_arvalid(i_s_axil_arvalid),
      .i_arready(o_s_axil_arready),
      .i_araddr (i_s_axil_araddr),
      .i_arprot (i_s_axil_arprot),
      .i_rvalid (o_s_axil_rvalid),
      .i_rready (i_s_axil_rready),
      .i_rdata  (o_s_axil_rdata),
      .i_rresp  (o_s_axil_rresp),
      .i_irq    (o_irq)
  );

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  function automatic void fail(input string message);
    errors++;
    if (errors == 1) first_error = message;
    $display("ERROR %s seed=%0d cycle=%0d: %s", test_name, seed, cycle, message);
  endfunction

  function automatic void note(input string message);
    $display("NOTE %s: %s", test_name, message);
  endfunction

  function automatic void check(input bit condition, input string message);
    if (!condition) fail(message);
  endfunction

  task automatic finish_test();
    for (int i = 0; i < engines; i++) begin
      if (i == 0) begin
        g_inst[0].u_dut.u_axi_checker.report($sformatf("axi%0d", i));
        g_inst[0].u_dut.u_axil_checker.report($sformatf("axil%0d", i));
      end else begin
        g_inst[INST-1].u_dut.u_axi_checker.report($sformatf("axi%0d", i));
        g_inst[INST-1].u_dut.u_axil_checker.report($sformatf("axil%0d", i));
      end
    end
    u_mem.print_stats();
    if (errors == 0) begin
      $display("PASS %s seed=%0d cycles=%0d", test_name, seed, cycle);
    end else begin
      $display("FAIL %s seed=%0d cycles=%0d errors=%0d: %s", test_name, seed, cycle, errors,
               first_error);
    end
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  task automatic kick();
    last_kick = cycle;
  endtask

  always @(posedge clk) begin
    if (cycle - last_kick > watchdog_limit) begin
      fail($sformatf("watchdog: no completion for %0d cycles", watchdog_limit));
      for (int i = 0; i < INST; i++) begin
        if (pending[i].size() != 0)
          $display(
              "NOTE %s: instance %0d waits for job index %0d (tag %0d, %0d bytes, order %0d)",
              test_name,
              i,
              pending[i][0].index,
              pending[i][0].tag,
              pending[i][0].length,
              pending[i][0].order
          );
      end
      $display("FAIL %s seed=%0d cycles=%0d errors=%0d: %s", test_name, seed, cycle, errors,
               first_error);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  function automatic int unsigned random32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int random_range(input int lo, input int hi);
    return lo + int'(random32() % (hi - lo + 1));
  endfunction

  function automatic bit coin();
    return random32() % 2 == 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Layout helpers
  // ---------------------------------------------------------------------------
  function automatic longint unsigned round4k(input longint unsigned bytes);
    return (bytes + 4095) & ~longint'(4095);
  endfunction

  function automatic longint unsigned block_bytes(input int code);
    return longint'(1024) << code;
  endfunction

  function automatic longint unsigned slot_bytes(input int code);
    return round4k(block_bytes(code)) + 3 * round4k(block_bytes(code) / 2);
  endfunction

  function automatic longint unsigned scratch_need(input int code);
    return 2 * round4k(8 * block_bytes(code)) + 2 * slot_bytes(code);
  endfunction

  function automatic longint unsigned scratch_base(input int inst);
    return scratch_addr[inst];
  endfunction

  function automatic longint unsigned array_base(input int inst, input int array);
    return scratch_base(inst) + longint'(array) * round4k(8 * block_bytes(scratch_code[inst]));
  endfunction

  function automatic longint unsigned l_buffer(input int inst, input int slot);
    return scratch_base(inst) + 2 * round4k(8 * block_bytes(scratch_code[inst])) +
        longint'(slot) * slot_bytes(scratch_code[inst]);
  endfunction

  function automatic longint unsigned dq_base(input int inst);
    return RING_BASE + longint'(inst) * RING_STRIDE;
  endfunction

  function automatic longint unsigned cq_base(input int inst);
    return dq_base(inst) + 64'h800;
  endfunction

  function automatic int record_bytes(input int m);
    if (m >= 4) return 8;
    if (m >= 2) return 4;
    if (m == 1) return 2;
    return 1;
  endfunction

  function automatic int blocks_of(input longint unsigned length, input int code);
    return int'((length + block_bytes(code) - 1) / block_bytes(code));
  endfunction

  // Buffers are placed one guard page apart, at the given byte offset
  function automatic longint unsigned alloc(input int unsigned bytes, input int offset);
    longint unsigned addr;
    addr      = round4k(heap_next) + GUARD + longint'(offset);
    heap_next = addr + 64'(bytes) + GUARD;
    return addr;
  endfunction

  // ---------------------------------------------------------------------------
  // Input data
  // ---------------------------------------------------------------------------
  function automatic void fill(input longint unsigned addr, input int unsigned length,
                               input int kind, input int unsigned fill_seed);
    if (tb_fill(u_mem.handle, model, addr, 64'(length), kind, fill_seed) != 0)
      fail($sformatf("model cannot generate input kind %0d", kind));
  endfunction

  function automatic string kind_name(input int kind);
    case (kind)
      FILL_RANDOM:   return "random";
      FILL_CONSTANT: return "constant";
      FILL_RAMP:     return "ramp";
      FILL_PERIODIC: return "periodic";
      FILL_TEXT:     return "text";
      default:       return "log";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  // Every access goes through one server process per instance. Verilator
  // inlines tasks at each call site, and the forked channel tasks of the
  // register master would otherwise be copied into every test.
  typedef struct {
    bit          is_write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    bit          strict;
  } reg_req_t;

  reg_req_t           reg_mailbox    [INST];
  bit                 reg_busy       [INST];
  int unsigned        reg_posted     [INST];
  int unsigned        reg_served     [INST];
  logic        [31:0] reg_rdata      [INST];
  logic        [ 1:0] reg_resp       [INST];
  int                 axil_delay;
  bit                 started = 1'b0;

  task automatic reg_access(input int inst, input bit is_write, input logic [11:0] addr,
                            input logic [31:0] data, input logic [3:0] strb, input bit strict,
                            output logic [31:0] rdata, output logic [1:0] resp);
    while (reg_busy[inst]) @(posedge clk);
    reg_busy[inst]    = 1'b1;
    reg_mailbox[inst] = '{is_write, addr, data, strb, strict};
    reg_posted[inst]++;
    while (reg_served[inst] != reg_posted[inst]) @(posedge clk);
    rdata          = reg_rdata[inst];
    resp           = reg_resp[inst];
    reg_busy[inst] = 1'b0;
  endtask

  for (genvar g = 0; g < INST; g++) begin : g_server
    initial begin
      reg_req_t request;
      reg_busy[g]   = 1'b0;
      reg_served[g] = 0;
      reg_posted[g] = 0;
      wait (started);
      g_inst[g].u_axil.set_seed(seed * 32'd7 + 32'd3 + g);
      forever begin
        wait (reg_posted[g] != reg_served[g]);
        request = reg_mailbox[g];
        g_inst[g].u_axil.set_delay(axil_delay);
        g_inst[g].u_axil.set_strict(request.strict);
        if (request.is_write) begin
          g_inst[g].u_axil.write32_strb(request.addr, request.data, request.strb, reg_resp[g]);
          reg_rdata[g] = '0;
        end else begin
          g_inst[g].u_axil.read32_resp(request.addr, reg_rdata[g], reg_resp[g]);
        end
        reg_served[g]++;
      end
    end
  end

  task automatic reg_write(input int inst, input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic [ 1:0] resp;
    reg_access(inst, 1'b1, addr, data, 4'hf, 1'b1, rdata, resp);
  endtask

  task automatic reg_write_resp(input int inst, input logic [11:0] addr, input logic [31:0] data,
                                input logic [3:0] strb, output logic [1:0] resp);
    logic [31:0] rdata;
    reg_access(inst, 1'b1, addr, data, strb, 1'b0, rdata, resp);
  endtask

  task automatic reg_read(input int inst, input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    reg_access(inst, 1'b0, addr, '0, 4'h0, 1'b1, data, resp);
  endtask

  task automatic reg_read_resp(input int inst, input logic [11:0] addr, output logic [31:0] data,
                               output logic [1:0] resp);
    reg_access(inst, 1'b0, addr, '0, 4'h0, 1'b0, data, resp);
  endtask

  function automatic void set_axil_delay(input int cycles);
    axil_delay = cycles;
  endfunction

  task automatic expect_reg(input int inst, input logic [11:0] addr, input logic [31:0] mask,
                            input logic [31:0] value, input string name);
    logic [31:0] data;
    reg_read(inst, addr, data);
    if ((data & mask) != (value & mask))
      fail($sformatf(
           "instance %0d %s reads 0x%08h, expected 0x%08h under mask 0x%08h",
           inst,
           name,
           data,
           value,
           mask
           ));
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Jobs in the engine are lost without a completion
  function automatic void forget_jobs(input int inst);
    dq_prod[inst]    = 0;
    cq_cons[inst]    = 0;
    block_seq[inst]  = 0;
    slot_known[inst] = 1'b1;
    epoch[inst]++;
    pending[inst].delete();
    completed[inst] = submitted[inst];
  endfunction

  // Returns on the first rising edge that samples reset released, so the next
  // access lands in the first cycle after reset.
  // A register access cut short by reset returns no data, so the epoch moves
  // on as reset is asserted and the completion monitor drops what it read.
  task automatic reset_engine(input int inst, input bit with_fabric, input int cycles);
    @(negedge clk);
    epoch[inst]++;
    rst_n[inst] = 1'b0;
    if (with_fabric) mem_rst_n[inst] = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n[inst]     = 1'b1;
    mem_rst_n[inst] = 1'b1;
    @(posedge clk);

    forget_jobs(inst);
    kick();
  endtask

  task automatic reset_all(input int cycles);
    @(negedge clk);
    for (int i = 0; i < INST; i++) epoch[i]++;
    rst_n     = '0;
    mem_rst_n = '0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n     = engine_on;
    mem_rst_n = engine_on;
    clk_on    = engine_on;
    @(posedge clk);
    for (int i = 0; i < INST; i++) forget_jobs(i);
    kick();
  endtask

  // A read issued on the first edge after reset must be accepted in the
  // cycle that follows
  task automatic first_cycle_read(input int inst, input logic [11:0] addr,
                                  input logic [31:0] expected, input string name);
    logic [31:0] data;
    bit accepted;
    set_axil_delay(0);
    fork
      reg_read(inst, addr, data);
      begin
        @(posedge clk);
        accepted = s_arvalid[inst] && s_arready[inst];
      end
    join
    check(accepted, $sformatf(
          "instance %0d %s read not accepted in the first cycle after reset", inst, name));
    check(data == expected, $sformatf(
          "instance %0d %s reads 0x%08h in the first cycle after reset, expected 0x%08h",
          inst,
          name,
          data,
          expected
          ));
  endtask

  task automatic first_cycle_write(input int inst, input logic [11:0] addr, input logic [31:0] data,
                                   input string name);
    bit accepted;
    set_axil_delay(0);
    fork
      reg_write(inst, addr, data);
      begin
        @(posedge clk);
        accepted = s_awvalid[inst] && s_awready[inst] && s_wvalid[inst] && s_wready[inst];
      end
    join
    check(accepted, $sformatf(
          "instance %0d %s write not accepted in the first cycle after reset", inst, name));
  endtask

  // ---------------------------------------------------------------------------
  // Engine setup
  // ---------------------------------------------------------------------------
  task automatic engine_init(input int inst, input int code);
    logic [31:0] data;
    logic [11:0] addrs[10] = '{
        REG_DQ_BASE_LO,
        REG_DQ_BASE_HI,
        REG_CQ_BASE_LO,
        REG_CQ_BASE_HI,
        REG_SCRATCH_BASE_LO,
        REG_SCRATCH_BASE_HI,
        REG_SCRATCH_SIZE,
        REG_SCRATCH_BLOCK,
        REG_IRQ_ENABLE,
        REG_CTRL
    };
    longint unsigned values[10];

    scratch_code[inst] = code;
    values[0] = dq_base(inst);
    values[1] = dq_base(inst) >> 32;
    values[2] = cq_base(inst);
    values[3] = cq_base(inst) >> 32;
    values[4] = scratch_base(inst);
    values[5] = scratch_base(inst) >> 32;
    values[6] = scratch_need(code);
    values[7] = longint'(code);
    values[8] = 64'h1f;
    values[9] = 64'd1 << CTRL_ENABLE;
    for (int i = 0; i < 10; i++) begin
      if (i == 9) begin
        reg_read(inst, REG_DQ_PROD, data);
        dq_prod[inst] = 32'(data[15:0]);
        reg_read(inst, REG_CQ_CONS, data);
        cq_cons[inst] = 32'(data[15:0]);
      end
      reg_write(inst, addrs[i], values[i][31:0]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  function automatic job_t new_job(input int inst, input int unsigned length, input int order,
                                   input int code, input bit second_chance);
    job_t job;
    job.inst          = inst;
    job.index         = 0;
    job.length        = length;
    job.capacity      = length + length / 4 + 4096;
    job.src           = alloc(length, 0);
    job.dst           = alloc(job.capacity, 0);
    job.order         = order;
    job.code          = code;
    job.second_chance = second_chance;
    job.irq           = 1'b1;
    job.tag           = next_tag++;
    job.allowed       = 1 << ST_OK;
    job.check_sort    = 1'b0;
    job.number        = 0;
    job.epoch         = 0;
    return job;
  endfunction

  function automatic void write_descriptor(input int inst, input int index, input job_t job);
    tb_write_descriptor(u_mem.handle, dq_base(inst) + 64'(index % RING_ENTRIES) * DESC_BYTES,
                        job.src, job.dst, job.length, job.capacity, job.order, job.code, int'({
                        job.irq, job.second_chance}), job.tag);
  endfunction

  // Writes the descriptor into the ring and hands it over with DQ_PROD
  task automatic submit(inout job_t job);
    int inst = job.inst;
    job.index  = int'(dq_prod[inst]);
    job.number = submitted[inst]++;
    job.epoch  = epoch[inst];
    write_descriptor(inst, job.index, job);
    dq_prod[inst] = (dq_prod[inst] + 1) & 32'hffff;
    pending[inst].push_back(job);
    if (verbose)
      note($sformatf(
           "submit inst %0d index %0d tag %0d: %0d bytes order %0d code %0d sc %0b",
           inst,
           job.index,
           job.tag,
           job.length,
           job.order,
           job.code,
           job.second_chance
           ));
    reg_write(inst, REG_DQ_PROD, dq_prod[inst]);
    kick();
  endtask

  // Waits until the scoreboard has checked the job
  task automatic wait_done(input job_t job);
    while (epoch[job.inst] == job.epoch && completed[job.inst] <= job.number) @(posedge clk);
  endtask

  task automatic wait_all(input int inst);
    while (pending[inst].size() != 0) @(posedge clk);
  endtask

  task automatic wait_pending(input int inst, input int most);
    while (pending[inst].size() > most) @(posedge clk);
  endtask

  task automatic run_job(inout job_t job);
    submit(job);
    wait_done(job);
  endtask

  task automatic abort_job(input int inst, input int index);
    reg_write(inst, REG_ABORT, index & 32'hffff);
  endtask

  // Sets HALT, optionally with HALT_ABORT, and waits for STATUS.HALTED
  task automatic halt(input int inst, input bit with_abort);
    logic [31:0] data;
    reg_write(inst, REG_CTRL,
              (32'd1 << CTRL_ENABLE) | (32'd1 << CTRL_HALT) | (32'(with_abort) << CTRL_HALT_ABORT));
    forever begin
      reg_read(inst, REG_STATUS, data);
      if (data[STATUS_HALTED]) break;
      repeat (32) @(posedge clk);
    end
  endtask

  task automatic resume(input int inst);
    reg_write(inst, REG_CTRL, 32'd1 << CTRL_ENABLE);
  endtask

  task automatic wait_idle(input int inst);
    logic [31:0] data;
    forever begin
      reg_read(inst, REG_STATUS, data);
      if (data[STATUS_IDLE]) break;
      repeat (32) @(posedge clk);
    end
  endtask

  task automatic wait_write_bursts(input int inst, input longint unsigned count);
    longint unsigned start = u_mem.wr_bursts[inst];
    while (u_mem.wr_bursts[inst] - start < count) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  function automatic string status_name(input int status);
    case (status)
      ST_OK:        return "OK";
      ST_INVALID:   return "INVALID";
      ST_MEM_ERROR: return "MEM_ERROR";
      ST_OVERFLOW:  return "OVERFLOW";
      ST_ABORTED:   return "ABORTED";
      default:      return $sformatf("code %0d", status);
    endcase
  endfunction

  function automatic string job_text(input job_t job);
    string variant = "plain";
    if (job.second_chance) variant = "second-chance";
    return $sformatf(
        "inst %0d index %0d tag %0d (%0d bytes, block %0d, order %0d, %s)",
        job.inst,
        job.index,
        job.tag,
        job.length,
        block_bytes(
            job.code
        ),
        job.order,
        variant
    );
  endfunction

  // Names the block and field that hold a stream offset
  function automatic string locate(input longint unsigned offset);
    int unsigned blocks = dbs_model_dpi_block_count(model);
    longint unsigned start;
    if (offset < 16) return $sformatf("stream header byte %0d", offset);
    for (int unsigned b = blocks; b > 0; b--) begin
      start = dbs_model_dpi_block_offset(model, b - 1);
      if (offset >= start) begin
        if (offset - start < 32)
          return $sformatf("block %0d header byte %0d", b - 1, offset - start);
        return $sformatf(
            "block %0d (n %0d) substream byte %0d",
            b - 1,
            dbs_model_dpi_block_length(
                model, b - 1
            ),
            offset - start - 32
        );
      end
    end
    return $sformatf("offset %0d", offset);
  endfunction

  task automatic check_stream(input job_t job, input int unsigned out_length);
    int status;
    longint unsigned expected;
    longint diff;

    status = dbs_model_dpi_load_mem(model, u_mem.handle, job.src, 64'(job.length));
    if (status == 0)
      status = dbs_model_dpi_compress(model, job.order, job.code, int'(job.second_chance));
    if (status != 0) begin
      fail($sformatf(
           "%s: model refused the job (%s)", job_text(job), dbs_model_dpi_status_name(status)));
      return;
    end
    expected = dbs_model_dpi_stream_length(model);

    if (longint'(out_length) != expected)
      fail($sformatf("%s: output length %0d, model %0d", job_text(job), out_length, expected));
    diff = dbs_model_dpi_compare_mem(model, u_mem.handle, job.dst);
    if (diff >= 0)
      fail($sformatf(
           "%s: first bad byte at stream offset %0d (%s): 0x%02h, model 0x%02h",
           job_text(
               job
           ),
           diff,
           locate(
               diff
           ),
           u_mem.read_byte(
               job.dst + diff
           ),
           dbs_model_dpi_stream_byte(
               model, diff
           )
           ));
    else if (diff < -1) fail("model is not linked to the memory model");

    status = dbs_model_dpi_decode_mem(model, u_mem.handle, job.dst, 64'(out_length));
    if (status != 0) begin
      fail($sformatf(
           "%s: decoder says %s at block %0d",
           job_text(
               job
           ),
           dbs_model_dpi_status_name(
               status
           ),
           dbs_model_dpi_bad_block(
               model
           )
           ));
    end else begin
      diff = dbs_model_dpi_decoded_mismatch(model);
      if (diff >= 0) fail($sformatf("%s: decoded byte %0d differs", job_text(job), diff));
    end
    check_container(job, out_length);
  endtask

  // Nothing may land in the guard pages around the destination, at or past
  // its capacity, or anywhere in the source
  task automatic check_guards(input job_t job);
    longint unsigned written;
    written = u_mem.bytes_written(job.dst - GUARD, GUARD);
    check(written == 0, $sformatf(
          "%s: %0d bytes written below the destination", job_text(job), written));
    written = u_mem.bytes_written(job.dst + 64'(job.capacity), GUARD);
    check(written == 0, $sformatf(
          "%s: %0d bytes written at or past dst + capacity", job_text(job), written));
    written = u_mem.bytes_written(job.src, 64'(job.length));
    check(written == 0, $sformatf("%s: %0d source bytes overwritten", job_text(job), written));
  endtask

  task automatic check_job(input job_t job, input cmpl_t completion);
    int blocks;
    longint unsigned last_n;

    if (completion.tag != job.tag)
      fail($sformatf("%s: completion carries tag %0d", job_text(job), completion.tag));
    if (!job.allowed[completion.status])
      fail($sformatf("%s: status %s", job_text(job), status_name(completion.status)));
    if (completion.status != ST_OK && completion.length != 0)
      fail($sformatf(
           "%s: status %s with length %0d",
           job_text(
               job
           ),
           status_name(
               completion.status
           ),
           completion.length
           ));
    if (verbose)
      note($sformatf(
           "%s: %s, %0d bytes", job_text(job), status_name(completion.status), completion.length));

    check_guards(job);
    if (completion.status == ST_OK) check_stream(job, completion.length);

    // Slot bookkeeping for the scratch checks
    blocks = (completion.status == ST_OK) ? blocks_of(64'(job.length), job.code) : 0;
    if (completion.status == ST_OK) begin
      for (int b = 0; b < blocks; b++) begin
        last_n = (b == blocks - 1) ? 64'(job.length) - longint'(b) * block_bytes(job.code) :
            block_bytes(job.code);
        sorted_blocks[job.inst].push_back(
            '{last_n[31:0], job.order, slot_known[job.inst] ? int'(block_seq[job.inst] % 2) : -1});
        block_seq[job.inst]++;
      end
    end else if (completion.status != ST_INVALID) begin
      slot_known[job.inst]   = 1'b0;
      counts_known[job.inst] = 1'b0;
    end

    if (job.check_sort && completion.status == ST_OK && blocks != 0) check_sort(job);
  endtask

  function automatic string transform_text(input int result, input int unsigned bad_slot,
                                           input int unsigned detail, input int unsigned primary);
    case (result)
      0: return "pass";
      1: return $sformatf("L is not a permutation (count of byte 0x%02h)", detail);
      2: return $sformatf("key order broken at L slot %0d (symbol 0x%02h)", bad_slot, detail);
      3: return $sformatf("position order broken at L slot %0d (symbol 0x%02h)", bad_slot, detail);
      4: return $sformatf("primary index %0d, expected %0d", primary, detail);
      default: return "transform check has no host memory";
    endcase
  endfunction

  // L of the job's last two blocks, read back from their slots. After a
  // stopped job the slot parity is unknown, so it is learned from the slot
  // that holds the last block's L.
  task automatic check_sort(input job_t job);
    int blocks = blocks_of(64'(job.length), job.code);
    int result;
    int other;
    int unsigned bad_slot;
    int unsigned detail;
    int unsigned primary;
    int unsigned n;
    int slot;
    longint unsigned offset;
    longint unsigned src;

    for (int b = blocks - 1; b >= 0 && b >= blocks - 2; b--) begin
      n = (b == blocks - 1) ? job.length - b * int'(block_bytes(job.code)) :
          int'(block_bytes(job.code));
      src = job.src + longint'(b) * block_bytes(job.code);
      offset = dbs_model_dpi_block_offset(model, b);
      primary = u_mem.read_word(job.dst + offset + 4);
      if (!slot_known[job.inst]) begin
        result = tb_check_transform(u_mem.handle, src, n, job.order, l_buffer(job.inst, 0), primary,
                                    bad_slot, detail);
        other = tb_check_transform(u_mem.handle, src, n, job.order, l_buffer(job.inst, 1), primary,
                                   bad_slot, detail);
        if (result != 0 && other != 0) begin
          fail($sformatf(
               "%s block %0d: L found in neither slot (slot 0: %s)",
               job_text(
                   job
               ),
               b,
               transform_text(
                   result, bad_slot, detail, primary
               )
               ));
          return;
        end
        slot = (result == 0) ? 0 : 1;
        if (int'((block_seq[job.inst] - 1) % 2) != slot) block_seq[job.inst]++;
        slot_known[job.inst] = 1'b1;
        for (int i = 0; i < sorted_blocks[job.inst].size(); i++) begin
          sorted_blocks[job.inst][i].slot = int'((block_seq[job.inst] -
              (64'(sorted_blocks[job.inst].size() - i))) % 2);
        end
        continue;
      end
      slot = int'((block_seq[job.inst] - 64'(blocks - b)) % 2);
      result = tb_check_transform(u_mem.handle, src, n, job.order, l_buffer(job.inst, slot),
                                  primary, bad_slot, detail);
      if (result != 0)
        fail($sformatf(
             "%s block %0d: %s", job_text(job), b, transform_text(result, bad_slot, detail, primary)
             ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Completion monitor
  // ---------------------------------------------------------------------------
  function automatic void read_completion(input int inst, output cmpl_t completion);
    longint unsigned entry;
    entry = cq_base(inst) + 64'(cq_cons[inst] % RING_ENTRIES) * CMPL_BYTES;
    completion.tag    = u_mem.read_word(entry);
    completion.status = int'(u_mem.read_byte(entry + 4));
    completion.length = u_mem.read_word(entry + 8);
    completion.index  = int'(cq_cons[inst]);
    if ((u_mem.read_word(entry + 4) >> 8) != 0 || u_mem.read_word(entry + 12) != 0)
      fail($sformatf("completion %0d has nonzero reserved bytes", cq_cons[inst]));
    cq_cons[inst] = (cq_cons[inst] + 1) & 32'hffff;
  endfunction

  // Polls CQ_PROD while jobs are pending, checks each completion against
  // its job and hands the entries back with CQ_CONS
  for (genvar g = 0; g < INST; g++) begin : g_monitor
    initial begin
      cmpl_t              completion;
      job_t               job;
      int unsigned        seen;
      logic        [31:0] prod;
      logic        [31:0] data;
      logic        [ 1:0] resp;
      forever begin
        @(posedge clk);
        if (pending[g].size() == 0 || !rst_n[g]) continue;
        seen = epoch[g];
        reg_access(g, 1'b0, REG_CQ_PROD, '0, 4'h0, 1'b1, prod, resp);
        if (epoch[g] != seen || pending[g].size() == 0) continue;
        if (prod[15:0] == cq_cons[g][15:0]) begin
          repeat (16 + random32() % 48) @(posedge clk);
          continue;
        end
        while (prod[15:0] != cq_cons[g][15:0] && pending[g].size() != 0) begin
          read_completion(g, completion);
          job = pending[g].pop_front();
          check_job(job, completion);
          last_completion[g] = completion;
          completed[g]++;
        end
        if (prod[15:0] != cq_cons[g][15:0]) begin
          fail($sformatf("instance %0d completion %0d without a pending job", g, cq_cons[g]));
          cq_cons[g] = 32'(prod[15:0]);
        end
        reg_access(g, 1'b1, REG_CQ_CONS, cq_cons[g], 4'hf, 1'b1, data, resp);
        kick();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scratch write counts
  // ---------------------------------------------------------------------------
  task automatic clear_counts();
    u_mem.clear_write_counts();
    clear_pass_counts();
    for (int i = 0; i < INST; i++) begin
      sorted_blocks[i].delete();
      counts_known[i] = pending[i].size() == 0;
    end
  endtask

  // Every slot of every pass written exactly once, and nothing else in the
  // record arrays or L buffers. Array 0 is A, 1 is B, 2 and 3 the L buffers.
  // The totals per array come first, then the runs of each pass on their own.
  task automatic check_scratch_counts(input int inst);
    longint unsigned base;
    longint unsigned size;
    longint unsigned bad;
    longint unsigned first_bad;
    int unsigned first_count;
    int unsigned first_expected;
    int k;
    longint unsigned n;
    string names[4] = '{"array A", "array B", "L buffer 0", "L buffer 1"};

    if (!counts_known[inst]) begin
      fail($sformatf("instance %0d scratch counts not known, check not run", inst));
      return;
    end
    foreach (sorted_blocks[inst][i]) begin
      if (sorted_blocks[inst][i].slot < 0) begin
        fail($sformatf("instance %0d block %0d has no known slot, counts not checked", inst, i));
        return;
      end
    end

    for (int array = 0; array < 4; array++) begin
      tb_marks_clear();
      foreach (sorted_blocks[inst][i]) begin
        k = sorted_blocks[inst][i].order;
        n = 64'(sorted_blocks[inst][i].n);
        if (array >= 2) begin
          if (sorted_blocks[inst][i].slot == array - 2) void'(tb_marks_add(n));
        end else begin
          for (int m = k - 1; m >= 1; m--) begin
            if ((k - 1 - m) % 2 == array) void'(tb_marks_add(n * record_bytes(m)));
          end
        end
      end
      base = (array >= 2) ? l_buffer(inst, array - 2) : array_base(inst, array);
      size = (array >= 2) ? round4k(block_bytes(scratch_code[inst])) :
          round4k(8 * block_bytes(scratch_code[inst]));
      bad = tb_marks_check(u_mem.handle, base, size, first_bad, first_count, first_expected);
      if (bad != 0)
        fail($sformatf(
             "instance %0d %s byte %0d written %0d times, expected %0d (%0d bytes differ)",
             inst,
             names[array],
             first_bad,
             first_count,
             first_expected,
             bad
             ));
    end
    check_pass_counts(inst);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  `include "tb_tests.svh"
  `include "tb_review_tests.svh"
  `include "tb_closure_tests.svh"
  `include "tb_perf_tests.svh"
  `include "tb_load_tests.svh"
  `include "tb_status_tests.svh"
  `include "tb_stream_tests.svh"
  `include "tb_audit_tests.svh"
  `include "tb_axi_tests.svh"
  `include "tb_rule_tests.svh"
  `include "tb_addr_tests.svh"
  `include "tb_desc_tests.svh"
  `include "tb_idle_tests.svh"
  `include "tb_idle_post_tests.svh"

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    longint unsigned limit;
    bit              known;

    errors      = 0;
    first_error = "";
    next_tag    = 32'h100;
    heap_next   = HEAP_BASE;
    last_kick   = 0;
    verbose     = $test$plusargs("verbose");
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    engines   = $test$plusargs("two") ? 2 : 1;
    engine_on = INST'((1 << engines) - 1);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("watchdog=%d", limit)) watchdog_limit = limit;
    else watchdog_limit = 3_000_000;
    rng_state = (seed == 0) ? 32'h2468_ace1 : seed * 32'h9e37_79b9 + 1;
    u_mem.set_seed(seed + 17);
    for (int i = 0; i < INST; i++) begin
      dq_prod[i]      = 0;
      cq_cons[i]      = 0;
      submitted[i]    = 0;
      completed[i]    = 0;
      epoch[i]        = 0;
      scratch_code[i] = 2;
      scratch_addr[i] = SCRATCH_AREA + longint'(i) * SCRATCH_STEP;
      block_seq[i]    = 0;
      slot_known[i]   = 1'b1;
      counts_known[i] = 1'b1;
      u_mem.set_latency(i, 200, 200);
    end
    axil_delay = 2;
    started    = 1'b1;
    if ($test$plusargs("axi_log")) u_mem.set_log(1'b1);

    reset_all(16);
    known = known_test(test_name) || known_closure_test(test_name) || known_perf_test(test_name) ||
        known_load_test(test_name) || known_status_test(test_name) ||
        known_stream_test(test_name) || known_audit_test(test_name) ||
        known_axi_test(test_name) || known_rule_test(test_name) || known_addr_test(test_name) ||
        known_desc_test(test_name) || known_idle_test(test_name) ||
        known_idle_post_test(test_name);
    if (!known) begin
      fail($sformatf("unknown test %s", test_name));
      finish_test();
    end
    test_go = 1'b1;
    wait (test_done);
    finish_test();
  end

endmodule
