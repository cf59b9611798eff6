// =============================================================================
// dbs_model_dpi_smoke.sv
// Link and call check of the model's DPI layer
// =============================================================================

module dbs_model_dpi_smoke;

  `include "dbs_model_dpi.svh"

  import "DPI-C" function chandle dbs_axi_mem_new(input int unsigned seed);
  import "DPI-C" function void dbs_axi_mem_poke(
    input chandle          handle,
    input longint unsigned addr,
    input byte unsigned    value
  );

  localparam longint unsigned SRC_ADDR = 64'h0000_1000_0003;
  localparam longint unsigned DST_ADDR = 64'h0000_2000_0011;
  localparam longint unsigned JOB_LEN = 64'd150_000;

  int passed;
  int failed;

  task automatic expect_true(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  initial begin
    chandle          model;
    chandle          mem;
    int              status;
    longint unsigned length;
    string           example;
    string           expected;

    model = dbs_model_dpi_new();
    mem = dbs_axi_mem_new(32'd7);

    // Job through memory
    status = dbs_model_dpi_generate(model, DBS_MODEL_FILL_TEXT, 64'd5, JOB_LEN);
    expect_true(status == DBS_MODEL_OK, "generate");
    expect_true(dbs_model_dpi_store_mem(model, mem, SRC_ADDR) == DBS_MODEL_OK, "store");
    expect_true(dbs_model_dpi_load_mem(model, mem, SRC_ADDR, JOB_LEN) == DBS_MODEL_OK, "load");
    status = dbs_model_dpi_compress(model, 4, 5, 1);
    expect_true(status == DBS_MODEL_OK, "compress");
    expect_true(dbs_model_dpi_block_count(model) == 5, "block count");
    expect_true(dbs_model_dpi_block_length(model, 4) == 150_000 - 4 * 32_768, "last block length");
    length = dbs_model_dpi_stream_length(model);
    for (longint unsigned i = 0; i < length; i++) begin
      dbs_axi_mem_poke(mem, DST_ADDR + i, dbs_model_dpi_stream_byte(model, i));
    end
    expect_true(dbs_model_dpi_compare_mem(model, mem, DST_ADDR) == -1, "compare");
    status = dbs_model_dpi_decode_mem(model, mem, DST_ADDR, length);
    expect_true(status == DBS_MODEL_OK, "decode");
    expect_true(dbs_model_dpi_decoded_mismatch(model) == -1, "decoded bytes");

    // Damaged stream
    dbs_axi_mem_poke(mem, DST_ADDR + length / 2, ~dbs_model_dpi_stream_byte(model, length / 2));
    expect_true(dbs_model_dpi_compare_mem(model, mem, DST_ADDR) == longint'(length / 2),
                "compare finds damage");
    status = dbs_model_dpi_decode_mem(model, mem, DST_ADDR, length);
    $display("damaged stream: %s in block %0d", dbs_model_dpi_status_name(status),
             dbs_model_dpi_bad_block(model));
    expect_true(status != DBS_MODEL_OK, "decode rejects damage");

    // Transform of ababbabaab at order 2
    example  = "ababbabaab";
    expected = "bbbababaaa";
    void'(dbs_model_dpi_set_length(model, 0));
    foreach (example[i]) dbs_model_dpi_put(model, longint'(i), example[i]);
    expect_true(dbs_model_dpi_transform(model, 2) == DBS_MODEL_OK, "transform");
    expect_true(dbs_model_dpi_primary(model) == 4, "primary index");
    for (int i = 0; i < 10; i++) begin
      expect_true(dbs_model_dpi_pass_byte(model, 0, longint'(i)) == expected[i], "L byte");
    end

    // Lane coder and formulas
    expect_true(dbs_model_dpi_encode_lane(model, 0) == DBS_MODEL_OK, "lane");
    expect_true(64'(dbs_model_dpi_lane_bytes(model, 0, 0)) == dbs_model_dpi_stream_length(model),
                "lane bytes");
    expect_true(dbs_model_dpi_stream_byte(model, 0) == 8'h00, "lane first byte");
    expect_true(dbs_model_dpi_sort_cycles(32'h10_0000, 4) == 64'd1_151_745, "sort cycles");
    expect_true(dbs_model_dpi_quarter_start(5, 3) == 5, "quarter start");

    dbs_model_dpi_delete(model);
    $display("dpi: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model DPI check failed");
    $finish;
  end

endmodule
