// =============================================================================
// dbs_ram_1rw.sv
// Single-port RAM wrapper
// =============================================================================

module dbs_ram_1rw #(
    parameter  int WORDS  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_wr,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
);

  // ---------------------------------------------------------------------------
  // Macro tiling
  // ---------------------------------------------------------------------------

  localparam int TILE_KINDS = 15;

`ifdef DBS_ASAP7
  localparam int FLOP_BITS = 4096;
  localparam int USE_MACRO = (WORDS * WIDTH > FLOP_BITS) ? 1 : 0;
`else
  localparam int USE_MACRO = 0;
`endif

  function automatic int tile_depth(input int kind);
    case (kind)
      0:       return 256;
      1:       return 64;
      2:       return 2048;
      3:       return 256;
      4:       return 256;
      5:       return 128;
      6:       return 64;
      7:       return 64;
      8:       return 64;
      9:       return 256;
      10:      return 256;
      11:      return 32;
      12:      return 512;
      13:      return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int tile_width(input int kind);
    case (kind)
      0:       return 256;
      1:       return 256;
      2:       return 39;
      3:       return 32;
      4:       return 34;
      5:       return 64;
      6:       return 21;
      7:       return 25;
      8:       return 28;
      9:       return 128;
      10:      return 64;
      11:      return 46;
      12:      return 8;
      13:      return 20;
      default: return 22;
    endcase
  endfunction

  // Each macro is charged 200 um2 on top of its area for halo, pins and read
  // mux, so that a large array takes a few large macros rather than many
  // small ones.
  localparam longint MACRO_OVERHEAD = 200000;

  // Liberty cell area in units of 0.001 um2
  function automatic longint tile_area(input int kind);
    case (kind)
      0:       return 2751883;
      1:       return 1517411;
      2:       return 3353857;
      3:       return 343985;
      4:       return 365484;
      5:       return 343985;
      6:       return 56435;
      7:       return 67185;
      8:       return 75247;
      9:       return 1375941;
      10:      return 687971;
      11:      return 61810;
      12:      return 171993;
      13:      return 53748;
      default: return 59122;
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
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [      ROW_W-1:0] row;
    logic [      ROW_W-1:0] rd_row_r;
    logic [  PAD_WIDTH-1:0] row_data    [ROWS];

    assign wr_data_pad = PAD_WIDTH'(i_wr_data);
    assign tile_addr   = TILE_ADDR_W'(i_addr);

    if (ROWS > 1) begin : g_rows
      assign row = i_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_single_row
      assign row = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_en) rd_row_r <= row;
    end

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        dbs_asap7_ram_tile #(
            .DEPTH(TILE_DEPTH),
            .WIDTH(TILE_WIDTH)
        ) u_tile (
            .i_clk    (i_clk),
            .i_en     (i_en && (row == ROW_W'(row_index))),
            .i_wr     (i_wr),
            .i_addr   (tile_addr),
            .i_wr_data(wr_data_pad[column*TILE_WIDTH+:TILE_WIDTH]),
            .o_rd_data(row_data[row_index][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    assign o_rd_data = row_data[rd_row_r][WIDTH-1:0];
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
      if (i_en && i_wr) mem_r[i_addr] <= i_wr_data;
    end

    // Every access returns the old word, as the macros do.
    always_ff @(posedge i_clk) begin
      if (i_en) rd_data_r <= mem_r[i_addr];
    end

    assign o_rd_data = rd_data_r;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    if (WORDS < 2) $error("dbs_ram_1rw: WORDS must be at least 2");
  end

  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> ({1'b0, i_addr} < (ADDR_W + 1)'(WORDS)));
`endif

endmodule
