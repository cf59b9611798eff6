// =============================================================================
// tb_dbs_crc32c_combine.sv
// Unit testbench for dbs_crc32c_combine
// =============================================================================

module tb_dbs_crc32c_combine;

  localparam logic [31:0] POLY = 32'h82F6_3B78;
  localparam int SMALL_CASES = 400;
  localparam int LARGE_CASES = 40;
  localparam int LATENCY_LIMIT = 27;
  localparam int MAX_LENGTH = 2 ** 25 - 1;
  localparam int LONG_LENGTHS[3] = '{65536, 1000003, 4194321};

  logic        clk;
  logic        rst_n;
  logic        start;
  logic [31:0] crc_a;
  logic [31:0] crc_b;
  logic [24:0] len_b;
  logic        busy;
  logic        done;
  logic [31:0] crc;
  int          passed;
  int          failed;
  int          worst_latency;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    start = 1'b0;
    crc_a = '0;
    crc_b = '0;
    len_b = '0;
  end

  always #5 clk = ~clk;

  dbs_crc32c_combine u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_start(start),
      .i_crc_a(crc_a),
      .i_crc_b(crc_b),
      .i_len_b(len_b),
      .o_busy (busy),
      .o_done (done),
      .o_crc  (crc)
  );

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] step_byte(input logic [31:0] state, input logic [7:0] value);
    logic [31:0] next;
    next = state ^ {24'd0, value};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      next = next[0] ? ((next >> 1) ^ POLY) : (next >> 1);
    end
    return next;
  endfunction

  function automatic logic [31:0] message_crc(input logic [7:0] message[$]);
    logic [31:0] state;
    state = '1;
    foreach (message[position]) state = step_byte(state, message[position]);
    return ~state;
  endfunction

  // crc(A) moved past len zero bytes, one register step per byte
  function automatic logic [31:0] shift_by_steps(input logic [31:0] value, input int len);
    logic [31:0] state;
    state = value;
    for (int position = 0; position < len; position++) state = step_byte(state, 8'd0);
    return state;
  endfunction

  // Product of reflected polynomials modulo P, one bit at a time
  function automatic logic [31:0] multiply(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] product;
    logic [31:0] shifted;
    product = '0;
    shifted = b;
    for (int bit_index = 31; bit_index >= 0; bit_index--) begin
      if (a[bit_index]) product = product ^ shifted;
      shifted = shifted[0] ? ((shifted >> 1) ^ POLY) : (shifted >> 1);
    end
    return product;
  endfunction

  // crc(A) moved past len zero bytes by square and multiply
  function automatic logic [31:0] shift_by_squares(input logic [31:0] value, input int len);
    logic [31:0] power;
    logic [31:0] result;
    power  = 32'h0080_0000;
    result = value;
    for (int bit_index = 0; bit_index < 25; bit_index++) begin
      if (len[bit_index]) result = multiply(result, power);
      power = multiply(power, power);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 5) $display("dbs_crc32c_combine: %s", what);
    end
  endtask

  task automatic run(input logic [31:0] part_a, input logic [31:0] part_b, input int len,
                     input logic [31:0] expected, input string name);
    int latency;
    @(posedge clk);
    start <= 1'b1;
    crc_a <= part_a;
    crc_b <= part_b;
    len_b <= 25'(len);
    @(posedge clk);
    start <= 1'b0;
    crc_a <= 32'($urandom);
    crc_b <= 32'($urandom);
    len_b <= 25'($urandom);
    latency = 0;
    do begin
      @(posedge clk);
      latency++;
      if (!done) check(busy, $sformatf("%s: busy dropped before done", name));
    end while (!done && latency < 2 * LATENCY_LIMIT);
    check(done && crc == expected, $sformatf(
          "%s: len %0d crc %h, expected %h", name, len, crc, expected));
    check(latency <= LATENCY_LIMIT, $sformatf("%s: done after %0d cycles", name, latency));
    if (latency > worst_latency) worst_latency = latency;
    @(posedge clk);
    check(!done && !busy, $sformatf("%s: done is not a single pulse", name));
  endtask

  initial begin
    logic [7:0] part_a[$];
    logic [7:0] part_b[$];
    logic [7:0] whole[$];
    logic [31:0] value_a;
    logic [31:0] value_b;
    int len;

    passed        = 0;
    failed        = 0;
    worst_latency = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Small parts against the CRC of the concatenation
    for (int index = 0; index < SMALL_CASES; index++) begin
      part_a.delete();
      part_b.delete();
      repeat ($urandom_range(64)) part_a.push_back(8'($urandom));
      repeat ((index % 8 == 0) ? index % 3 : $urandom_range(600)) part_b.push_back(8'($urandom));
      whole = {part_a, part_b};
      run(message_crc(part_a), message_crc(part_b), part_b.size(), message_crc(whole), "small");
    end

    // Long second parts, still against the concatenation
    foreach (LONG_LENGTHS[index]) begin
      len = LONG_LENGTHS[index];
      part_a.delete();
      part_b.delete();
      repeat (1 + $urandom_range(40)) part_a.push_back(8'($urandom));
      repeat (len) part_b.push_back(8'($urandom));
      whole = {part_a, part_b};
      run(message_crc(part_a), message_crc(part_b), len, message_crc(whole), "long");
    end

    // The square-and-multiply reference agrees with plain stepping
    for (int index = 0; index < 20; index++) begin
      value_a = 32'($urandom);
      len = $urandom_range(200000);
      check(shift_by_squares(value_a, len) == shift_by_steps(value_a, len), $sformatf(
            "reference shifts disagree at len %0d", len));
    end

    // Largest length, stepped through every zero byte
    value_a = 32'($urandom);
    value_b = 32'($urandom);
    run(value_a, value_b, MAX_LENGTH, shift_by_steps(value_a, MAX_LENGTH) ^ value_b, "maximum");

    // Random large lengths against square and multiply
    for (int index = 0; index < LARGE_CASES; index++) begin
      value_a = 32'($urandom);
      value_b = 32'($urandom);
      len = (index < 25) ? (1 << index) : $urandom_range(MAX_LENGTH);
      run(value_a, value_b, len, shift_by_squares(value_a, len) ^ value_b, "large");
    end

    $display("dbs_crc32c_combine: worst latency %0d cycles", worst_latency);
    $display("dbs_crc32c_combine: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "dbs_crc32c_combine failed");
    $finish;
  end

endmodule
