// =============================================================================
// dbs_crc32c_combine.sv
// CRC-32C of a concatenation from the parts' CRCs
// =============================================================================

module dbs_crc32c_combine (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_start,
    input  logic [31:0] i_crc_a,
    input  logic [31:0] i_crc_b,
    input  logic [24:0] i_len_b,
    output logic        o_busy,
    output logic        o_done,
    output logic [31:0] o_crc
);

  // Low coefficients of P in normal bit order, x^0 in bit 0
  localparam logic [31:0] POLY_NORMAL = 32'h1EDC_6F41;
  localparam int PRODUCT_W = 63;
  localparam int HIGH_W = PRODUCT_W - 32;

  // ---------------------------------------------------------------------------
  // Field multiply
  // ---------------------------------------------------------------------------

  // Row j selects the product bits x^32 to x^62 whose remainder has bit j set.
  function automatic logic [31:0][HIGH_W-1:0] reduce_rows();
    logic [31:0][HIGH_W-1:0] rows;
    logic [31:0] remainder;
    remainder = POLY_NORMAL;
    for (int power = 32; power < PRODUCT_W; power++) begin
      for (int out_bit = 0; out_bit < 32; out_bit++) begin
        rows[out_bit][power-32] = remainder[out_bit];
      end
      remainder = remainder[31] ? ((remainder << 1) ^ POLY_NORMAL) : (remainder << 1);
    end
    return rows;
  endfunction

  localparam logic [31:0][HIGH_W-1:0] REDUCE_ROW = reduce_rows();

  function automatic logic [31:0] reverse(input logic [31:0] value);
    logic [31:0] reversed;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      reversed[bit_index] = value[31-bit_index];
    end
    return reversed;
  endfunction

  logic [         31:0] acc_r;
  logic [         31:0] power;
  logic [         31:0] acc_normal;
  logic [         31:0] power_normal;
  logic [PRODUCT_W-1:0] product;
  logic [         31:0] remainder;
  logic [         31:0] acc_product;

  // Carry-less product in normal order, one balanced XOR tree per bit
  always_comb begin
    logic [31:0] terms;
    acc_normal   = reverse(acc_r);
    power_normal = reverse(power);
    for (int out_bit = 0; out_bit < PRODUCT_W; out_bit++) begin
      for (int in_bit = 0; in_bit < 32; in_bit++) begin
        terms[in_bit] = (out_bit - in_bit >= 0) && (out_bit - in_bit < 32) &&
            acc_normal[in_bit] && power_normal[(out_bit-in_bit)%32];
      end
      product[out_bit] = ^terms;
    end
  end

  always_comb begin
    for (int out_bit = 0; out_bit < 32; out_bit++) begin
      remainder[out_bit] = product[out_bit] ^ (^(product[PRODUCT_W-1:32] & REDUCE_ROW[out_bit]));
    end
  end

  assign acc_product = reverse(remainder);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic        busy_r;
  logic        done_r;
  logic [24:0] len_r;
  logic [ 4:0] index_r;
  logic [31:0] crc_b_r;
  logic [31:0] crc_r;

  dbs_crc32c_table u_table (
      .i_index(index_r),
      .o_value(power)
  );

  // crc(A) * x^(8 * len(B)) + crc(B) is crc(A || B), because the initial and
  // final inversions of the two parts cancel.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      done_r  <= 1'b0;
      len_r   <= '0;
      index_r <= '0;
    end else begin
      done_r <= 1'b0;
      if (i_start && !busy_r) begin
        busy_r  <= 1'b1;
        len_r   <= i_len_b;
        index_r <= '0;
      end else if (busy_r) begin
        if (len_r == '0) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end else begin
          len_r   <= len_r >> 1;
          index_r <= index_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && !busy_r) begin
      acc_r   <= i_crc_a;
      crc_b_r <= i_crc_b;
    end else if (busy_r && len_r[0]) begin
      acc_r <= acc_product;
    end

    if (busy_r && (len_r == '0)) crc_r <= acc_r ^ crc_b_r;
  end

  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_crc  = crc_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

  a_done_after_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !o_busy);

  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (len_r != '0) |-> (index_r < 5'd25));
`endif

endmodule
