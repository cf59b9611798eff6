// =============================================================================
// dbs_asap7_tile_array.sv
// ASAP7 RAM macros tiled to a word count and width
// =============================================================================

module dbs_asap7_tile_array #(
    parameter  int WORDS    = 256,
    parameter  int WIDTH    = 64,
    parameter  int TWO_PORT = 1,
    localparam int ADDR_W   = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic [ WIDTH-1:0] i_wr_mask
);

  // ---------------------------------------------------------------------------
  // Macro sizes
  // ---------------------------------------------------------------------------
  // Area is the Liberty cell area in units of 0.001 um2.
  typedef struct packed {
    int     depth;
    int     width;
    longint area;
  } tile_t;

  localparam int TILE_KINDS = (TWO_PORT != 0) ? 3 : 15;

  // verilog_format: off
  function automatic tile_t tile_kind(input int kind);
    if (TWO_PORT != 0) begin
      // fakeregfile
      case (kind)
        0:       return '{ 128,  64,  275188};
        1:       return '{  64,  64,  229324};
        default: return '{  32,  46,   82413};
      endcase
    end else begin
      // fakeram7, then fakeram from kind 9
      case (kind)
        0:       return '{ 256, 256, 2751883};
        1:       return '{  64, 256, 1517411};
        2:       return '{2048,  39, 3353857};
        3:       return '{ 256,  32,  343985};
        4:       return '{ 256,  34,  365484};
        5:       return '{ 128,  64,  343985};
        6:       return '{  64,  21,   56435};
        7:       return '{  64,  25,   67185};
        8:       return '{  64,  28,   75247};
        9:       return '{ 256, 128, 1375941};
        10:      return '{ 256,  64,  687971};
        11:      return '{  32,  46,   61810};
        12:      return '{ 512,   8,  171993};
        13:      return '{  64,  20,   53748};
        default: return '{  64,  22,   59122};
      endcase
    end
  endfunction
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Tile choice
  // ---------------------------------------------------------------------------
  // Each macro is charged 200 um2 on top of its area for halo, pins and read
  // mux, so that a large array takes a few large macros rather than many
  // small ones.
  localparam longint MACRO_OVERHEAD = 200000;

  function automatic longint tiled_area(input int kind);
    tile_t tile;
    int    rows;
    int    columns;
    tile    = tile_kind(kind);
    rows    = (WORDS + tile.depth - 1) / tile.depth;
    columns = (WIDTH + tile.width - 1) / tile.width;
    return longint'(rows) * longint'(columns) * (tile.area + MACRO_OVERHEAD);
  endfunction

  function automatic int best_tile();
    int best;
    best = 0;
    for (int kind = 1; kind < TILE_KINDS; kind++) begin
      if (tiled_area(kind) < tiled_area(best)) best = kind;
    end
    return best;
  endfunction

  localparam tile_t TILE = tile_kind(best_tile());
  localparam int TILE_DEPTH = TILE.depth;
  localparam int TILE_WIDTH = TILE.width;
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROWS = (WORDS + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_WIDTH = COLUMNS * TILE_WIDTH;

  // ---------------------------------------------------------------------------
  // Row select and padding
  // ---------------------------------------------------------------------------
  logic [  PAD_WIDTH-1:0] wr_data_pad;
  logic [  PAD_WIDTH-1:0] wr_mask_pad;
  logic [TILE_ADDR_W-1:0] wr_tile_addr;
  logic [TILE_ADDR_W-1:0] rd_tile_addr;
  logic [      ROW_W-1:0] wr_row;
  logic [      ROW_W-1:0] rd_row;
  logic [      ROW_W-1:0] rd_row_r;
  logic [  PAD_WIDTH-1:0] row_data     [ROWS];

  assign wr_data_pad  = PAD_WIDTH'(i_wr_data);
  assign wr_mask_pad  = PAD_WIDTH'(i_wr_mask);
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

  assign o_rd_data = row_data[rd_row_r][WIDTH-1:0];

  // ---------------------------------------------------------------------------
  // Tiles
  // ---------------------------------------------------------------------------
  // The single-port macros take their one address from the read port, and
  // i_wr_en marks the access as a write.
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      if (TWO_PORT != 0) begin : g_two_port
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
      end else begin : g_one_port
        dbs_asap7_ram_tile #(
            .DEPTH(TILE_DEPTH),
            .WIDTH(TILE_WIDTH)
        ) u_tile (
            .i_clk    (i_clk),
            .i_en     (i_rd_en && (rd_row == ROW_W'(row))),
            .i_wr     (i_wr_en),
            .i_addr   (rd_tile_addr),
            .i_wr_data(wr_data_pad[column*TILE_WIDTH+:TILE_WIDTH]),
            .o_rd_data(row_data[row][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  end

  if (TWO_PORT == 0) begin : g_one_port_unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_write_port;
    assign unused_write_port = ^{wr_row, wr_tile_addr, wr_mask_pad};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (TWO_PORT == 0) begin : g_one_port_checks
    a_one_address :
    assert property (@(posedge i_clk) (i_rd_en && i_wr_en) |-> (i_wr_addr == i_rd_addr));
  end
`endif

endmodule
