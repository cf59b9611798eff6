// =============================================================================
// dbs_ram_1r1w.sv
// One-read one-write RAM wrapper with byte enables
// =============================================================================

module dbs_ram_1r1w #(
    parameter  int WORDS   = 256,
    parameter  int WIDTH   = 32,
    parameter  int BYTE_EN = 0,
    parameter  int OUT_REG = 0,
    localparam int ADDR_W  = $clog2(WORDS),
    localparam int LANES   = (WIDTH + 7) / 8
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic [ LANES-1:0] i_wr_be,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  // ---------------------------------------------------------------------------
  // Macro tiling
  // ---------------------------------------------------------------------------

  localparam int TILE_KINDS = 3;

`ifdef DBS_ASAP7
  localparam int FLOP_BITS = 4096;
  localparam int USE_MACRO = (WORDS * WIDTH > FLOP_BITS) ? 1 : 0;
`else
  localparam int USE_MACRO = 0;
`endif

  function automatic int tile_depth(input int kind);
    case (kind)
      0:       return 128;
      1:       return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int tile_width(input int kind);
    case (kind)
      0:       return 64;
      1:       return 64;
      default: return 46;
    endcase
  endfunction

  // Each macro is charged 200 um2 on top of its area for halo, pins and read
  // mux, so that a large array takes a few large macros rather than many
  // small ones.
  localparam longint MACRO_OVERHEAD = 200000;

  // Liberty cell area in units of 0.001 um2
  function automatic longint tile_area(input int kind);
    case (kind)
      0:       return 275188;
      1:       return 229324;
      default: return 82413;
    endcase
  endfunction

  function automatic longint tiled_area(input int kind);
    int rows;
    int columns;
    rows    = (WORDS + tile_depth(kind) - 1) / tile_depth(kind);
    columns = (WIDTH + tile_width(kind) - 1) / tile_width(kind);
    return longint'(rows) * longint'(columns) * (tile_area(kind) + MACRO_OVERHEAD);
  endfunction

  function automatic int best_tile();
    int best;
    best = 0;
    for (int kind = 1; kind < TILE_KINDS; kind++) begin
      if (tiled_area(kind) < tiled_area(best)) best = kind;
    end
    return best;
  endfunction

  // ---------------------------------------------------------------------------
  // Write mask
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] wr_mask;
  logic [WIDTH-1:0] rd_data;

  always_comb begin
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      wr_mask[bit_index] = (BYTE_EN == 0) || i_wr_be[bit_index/8];
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  if (USE_MACRO != 0) begin : g_macro
    localparam int TILE = best_tile();
    localparam int TILE_DEPTH = tile_depth(TILE);
    localparam int TILE_WIDTH = tile_width(TILE);
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROWS = (WORDS + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_WIDTH = COLUMNS * TILE_WIDTH;

    logic [  PAD_WIDTH-1:0] wr_data_pad;
    logic [  PAD_WIDTH-1:0] wr_mask_pad;
    logic [TILE_ADDR_W-1:0] wr_tile_addr;
    logic [TILE_ADDR_W-1:0] rd_tile_addr;
    logic [      ROW_W-1:0] wr_row;
    logic [      ROW_W-1:0] rd_row;
    logic [      ROW_W-1:0] rd_row_r;
    logic [  PAD_WIDTH-1:0] row_data     [ROWS];

    assign wr_data_pad  = PAD_WIDTH'(i_wr_data);
    assign wr_mask_pad  = PAD_WIDTH'(wr_mask);
    assign wr_tile_addr = TILE_ADDR_W'(i_wr_addr);
    assign rd_tile_addr = TILE_ADDR_W'(i_rd_addr);

    if (ROWS > 1) begin : g_rows
      assign wr_row = i_wr_addr[ADDR_W-1:TILE_ADDR_W];
      assign rd_row = i_rd_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_single_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) rd_row_r <= rd_row;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        dbs_asap7_regfile_tile #(
            .DEPTH(TILE_DEPTH),
            .WIDTH(TILE_WIDTH)
        ) u_tile (
            .i_clk    (i_clk),
            .i_rd_en  (i_rd_en && (rd_row == ROW_W'(row))),
            .i_rd_addr(rd_tile_addr),
            .o_rd_data(row_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
            .i_wr_en  (i_wr_en && (wr_row == ROW_W'(row))),
            .i_wr_addr(wr_tile_addr),
            .i_wr_data(wr_data_pad[column*TILE_WIDTH+:TILE_WIDTH]),
            .i_wr_mask(wr_mask_pad[column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    assign rd_data = row_data[rd_row_r][WIDTH-1:0];
  end else begin : g_array
    logic [WIDTH-1:0] mem_r     [WORDS];
    logic [WIDTH-1:0] rd_data_r;

`ifndef SYNTHESIS
    initial begin
      logic [WIDTH-1:0] fill;
      for (int word = 0; word < WORDS; word++) begin
        for (int part = 0; part < WIDTH; part += 32) fill = WIDTH'({fill, $urandom});
        mem_r[word] = fill;
      end
    end
`endif

    // A plain always block is used because the random start above is a
    // second writer of the array, which always_ff does not allow.
    always @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= (mem_r[i_wr_addr] & ~wr_mask) | (i_wr_data & wr_mask);
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) rd_data_r <= mem_r[i_rd_addr];
    end

    assign rd_data = rd_data_r;
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------

  if (OUT_REG != 0) begin : g_out_reg
    logic [WIDTH-1:0] out_data_r;

    always_ff @(posedge i_clk) begin
      out_data_r <= rd_data;
    end

    assign o_rd_data = out_data_r;
  end else begin : g_out_direct
    assign o_rd_data = rd_data;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    if (WORDS < 2) $error("dbs_ram_1r1w: WORDS must be at least 2");
  end

  a_wr_addr_range :
  assert property (@(posedge i_clk) i_wr_en |-> ({1'b0, i_wr_addr} < (ADDR_W + 1)'(WORDS)));

  a_rd_addr_range :
  assert property (@(posedge i_clk) i_rd_en |-> ({1'b0, i_rd_addr} < (ADDR_W + 1)'(WORDS)));
`endif

endmodule
