// =============================================================================
// dbs_flush_fifo_formal.sv
// Formal harness of the scatter lane flush FIFO
// =============================================================================

module dbs_flush_fifo_formal
  import dbs_pkg::*;
#(
    parameter  int LINES   = 4,
    parameter  int INDEX_W = 2,
    localparam int COUNT_W = $clog2(LINES + 1)
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_push,
    input logic [LINE_BYTES*8-1:0] i_push_data,
    input logic [  LINE_BYTES-1:0] i_push_strb,
    input logic [     INDEX_W-1:0] i_push_index,
    input logic [             1:0] i_push_first,
    input logic [             1:0] i_push_last,
    input logic                    i_beat_ready,
    input logic                    i_watch
);

  localparam int SAMPLE_W = 2;
  localparam int OPEN_W = COUNT_W + 2;

  // The top data bit and the low strobe bit of a beat stand for the whole
  // beat, as every bit of a bank takes the same path
  function automatic logic [SAMPLE_W-1:0] sample (input logic [DATA_W-1:0] data,
                                                  input logic [STRB_W-1:0] strb);
    return {data[DATA_W-1], strb[0]};
  endfunction

  logic [COUNT_W-1:0] count;
  logic               empty;
  logic               beat_valid;
  logic [ DATA_W-1:0] beat_data;
  logic [ STRB_W-1:0] beat_strb;
  logic [INDEX_W-1:0] beat_index;
  logic [        1:0] beat_number;
  logic [        1:0] beat_count_m1;
  logic               beat_first;
  logic               beat_last;

  dbs_flush_fifo #(
      .LINES  (LINES),
      .INDEX_W(INDEX_W)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_push         (i_push),
      .i_push_data    (i_push_data),
      .i_push_strb    (i_push_strb),
      .i_push_index   (i_push_index),
      .i_push_first   (i_push_first),
      .i_push_last    (i_push_last),
      .o_count        (count),
      .o_empty        (empty),
      .o_beat_valid   (beat_valid),
      .i_beat_ready   (i_beat_ready),
      .o_beat_data    (beat_data),
      .o_beat_strb    (beat_strb),
      .o_beat_index   (beat_index),
      .o_beat_number  (beat_number),
      .o_beat_count_m1(beat_count_m1),
      .o_beat_first   (beat_first),
      .o_beat_last    (beat_last)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  // Only an initial value can mark the first step of a formal trace
  /* verilator lint_off PROCASSINIT */
  logic started_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) started_r <= 1'b1;

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // The lane pushes only below the full count, with the first beat not after the last
  m_push_room :
  assume property (@(posedge i_clk) !i_push || (count != COUNT_W'(LINES)));

  m_push_order :
  assume property (@(posedge i_clk) !i_push || (i_push_first <= i_push_last));

  // ---------------------------------------------------------------------------
  // Lines open
  // ---------------------------------------------------------------------------
  logic              pop;
  logic              line_done;
  logic [OPEN_W-1:0] open_r;

  assign pop       = beat_valid && i_beat_ready;
  assign line_done = pop && beat_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else begin
      open_r <= open_r + OPEN_W'(i_push) - OPEN_W'(line_done);
    end
  end

  // ---------------------------------------------------------------------------
  // Watched line
  // ---------------------------------------------------------------------------

  // One pushed line, chosen by i_watch, is followed with the number of lines
  // still ahead of it. Its beats must come out next, once each, in order.
  logic                                watch_in_r;
  logic                                watch_done_r;
  logic [    OPEN_W-1:0]               ahead_r;
  logic [   INDEX_W-1:0]               watch_index_r;
  logic [           1:0]               watch_first_r;
  logic [           1:0]               watch_last_r;
  logic [           1:0]               watch_next_r;
  logic [LINE_BEATS-1:0][SAMPLE_W-1:0] watch_data_r;
  logic                                watch_start;
  logic                                watch_head;

  assign watch_start = i_push && i_watch && !watch_in_r && !watch_done_r;
  assign watch_head  = watch_in_r && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_in_r   <= 1'b0;
      watch_done_r <= 1'b0;
    end else if (watch_start) begin
      watch_in_r   <= 1'b1;
      ahead_r      <= open_r - OPEN_W'(line_done);
      watch_next_r <= i_push_first;
    end else if (watch_in_r && pop) begin
      if (!watch_head) begin
        if (beat_last) ahead_r <= ahead_r - 1'b1;
      end else if (beat_last) begin
        watch_in_r   <= 1'b0;
        watch_done_r <= 1'b1;
      end else begin
        watch_next_r <= watch_next_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (watch_start) begin
      watch_index_r <= i_push_index;
      watch_first_r <= i_push_first;
      watch_last_r  <= i_push_last;
      for (int beat = 0; beat < LINE_BEATS; beat++) begin
        watch_data_r[beat] <=
            sample (i_push_data[beat*DATA_W+:DATA_W], i_push_strb[beat*STRB_W+:STRB_W]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic beat_match;

  assign beat_match = (beat_index == watch_index_r) && (beat_number == watch_next_r) &&
      (beat_count_m1 == (watch_last_r - watch_first_r)) &&
      (beat_first == (watch_next_r == watch_first_r)) &&
      (beat_last == (watch_next_r == watch_last_r)) &&
      (sample(
      beat_data, beat_strb
  ) == watch_data_r[watch_next_r]);

  // The watched line's beats are the next to leave, whole and in order
  a_line_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(watch_head && pop && !beat_match));

  // No beat leaves without a line, and no line is counted twice
  a_no_extra_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pop && (open_r == '0)));

  a_watch_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(watch_in_r && (ahead_r >= open_r)));

  // Lines whose last beat has left the RAM wait in the fetch stage and the
  // two-entry output queue
  a_open_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r <= OPEN_W'(LINES + 3));

  a_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) empty == (open_r == '0));

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------
  localparam int SLOT_W = $clog2(LINES);
  localparam int SEQ = 3;

  typedef struct packed {
    logic                valid;
    logic [1:0]          number;
    logic [1:0]          count_m1;
    logic                first;
    logic                last;
    logic [INDEX_W-1:0]  index;
    logic [SAMPLE_W-1:0] data;
  } view_t;

  // Beats past the RAM, oldest first, and the next beat in the RAM
  view_t               out_view        [    2];
  view_t               fetch_view;
  view_t               seq             [  SEQ];
  view_t               ram_view;
  logic  [        1:0] seq_len;
  logic  [ OPEN_W-1:0] lasts_before    [SEQ+1];
  logic  [ OPEN_W-1:0] lasts_pending;
  logic  [ SLOT_W-1:0] watch_slot;
  logic                watch_in_ram;
  logic  [        1:0] head_first;
  logic  [        1:0] head_last;
  logic  [        1:0] watch_ram_first;
  logic  [        1:0] watch_ram_last;
  logic  [INDEX_W-1:0] watch_ram_index;
  logic  [INDEX_W-1:0] head_index;
  logic  [        1:0] line_last       [  SEQ];
  logic                ram_lines_ok;

  function automatic logic [SAMPLE_W-1:0] bank_sample(input logic [DATA_W+STRB_W-1:0] word);
    return sample (word[DATA_W+STRB_W-1-:DATA_W], word[STRB_W-1:0]);
  endfunction

  logic [LINE_BEATS-1:0][DATA_W+STRB_W-1:0] bank_read;
  logic [LINE_BEATS-1:0][DATA_W+STRB_W-1:0] bank_head;
  logic [LINE_BEATS-1:0][DATA_W+STRB_W-1:0] bank_watch;

  for (genvar bank = 0; bank < LINE_BEATS; bank++) begin : g_bank_view
    assign bank_read[bank]  = u_dut.g_bank[bank].u_ram.g_array.rd_data_r;
    assign bank_head[bank]  = u_dut.g_bank[bank].u_ram.g_array.mem_r[u_dut.head_r];
    assign bank_watch[bank] = u_dut.g_bank[bank].u_ram.g_array.mem_r[watch_slot];
  end

  always_comb begin
    for (int entry = 0; entry < 2; entry++) begin
      out_view[entry].valid = (u_dut.out_count_r > 2'(entry));
      out_view[entry].number = u_dut.out_r[u_dut.out_head_r^1'(entry)].number;
      out_view[entry].count_m1 = u_dut.out_r[u_dut.out_head_r^1'(entry)].count_m1;
      out_view[entry].first = u_dut.out_r[u_dut.out_head_r^1'(entry)].first;
      out_view[entry].last = u_dut.out_r[u_dut.out_head_r^1'(entry)].last;
      out_view[entry].index = u_dut.out_r[u_dut.out_head_r^1'(entry)].index;
      out_view[entry].data = sample (u_dut.out_r[u_dut.out_head_r^1'(entry)].data,
                                     u_dut.out_r[u_dut.out_head_r^1'(entry)].strb);
    end

    fetch_view.valid    = u_dut.fetch_valid_r;
    fetch_view.number   = u_dut.fetch_bank_r;
    fetch_view.count_m1 = u_dut.fetch_count_m1_r;
    fetch_view.first    = u_dut.fetch_first_r;
    fetch_view.last     = u_dut.fetch_last_r;
    fetch_view.index    = u_dut.u_index_ram.g_array.rd_data_r;
    fetch_view.data     = bank_sample(bank_read[u_dut.fetch_bank_r]);

    seq_len             = u_dut.out_count_r + 2'(u_dut.fetch_valid_r);
    seq[0]              = out_view[0].valid ? out_view[0] : fetch_view;
    seq[1]              = out_view[1].valid ? out_view[1] : fetch_view;
    seq[2]              = fetch_view;
    for (int entry = 0; entry < SEQ; entry++) seq[entry].valid = (seq_len > 2'(entry));

    ram_view.valid    = (u_dut.count_r != '0);
    ram_view.number   = u_dut.first_r[u_dut.head_r] + u_dut.offset_r;
    ram_view.count_m1 = u_dut.last_r[u_dut.head_r] - u_dut.first_r[u_dut.head_r];
    ram_view.first    = (u_dut.offset_r == '0);
    ram_view.last     = (ram_view.number == u_dut.last_r[u_dut.head_r]);
    ram_view.index    = u_dut.u_index_ram.g_array.mem_r[u_dut.head_r];
    ram_view.data     = bank_sample(bank_head[ram_view.number]);

    lasts_before[0]   = '0;
    for (int entry = 0; entry < SEQ; entry++) begin
      lasts_before[entry+1] = lasts_before[entry] + OPEN_W'(seq[entry].valid && seq[entry].last);
    end
    lasts_pending   = lasts_before[SEQ];

    watch_in_ram    = watch_in_r && (ahead_r >= lasts_pending);
    watch_slot      = u_dut.head_r + SLOT_W'(ahead_r - lasts_pending);

    head_first      = u_dut.first_r[u_dut.head_r];
    head_last       = u_dut.last_r[u_dut.head_r];
    watch_ram_first = u_dut.first_r[watch_slot];
    watch_ram_last  = u_dut.last_r[watch_slot];
    watch_ram_index = u_dut.u_index_ram.g_array.mem_r[watch_slot];
    head_index      = u_dut.u_index_ram.g_array.mem_r[u_dut.head_r];

    ram_lines_ok    = 1'b1;
    for (int slot = 0; slot < LINES; slot++) begin
      if ((COUNT_W'(SLOT_W'(SLOT_W'(slot) - u_dut.head_r)) < u_dut.count_r) &&
          (u_dut.first_r[slot] > u_dut.last_r[slot]))
        ram_lines_ok = 1'b0;
    end

    // Number of the last beat of each waiting beat's line
    line_last[SEQ-1] = (seq[SEQ-1].valid && seq[SEQ-1].last) ? seq[SEQ-1].number : head_last;
    for (int entry = SEQ - 2; entry >= 0; entry--) begin
      line_last[entry] = (seq[entry].valid && seq[entry].last) ? seq[entry].number :
                         seq[entry+1].valid ? line_last[entry+1] : head_last;
    end
  end

  h_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (SLOT_W'(u_dut.tail_r - u_dut.head_r) == SLOT_W'(u_dut.count_r)) &&
      (u_dut.count_r <= COUNT_W'(LINES)) &&
      ((3'(u_dut.out_count_r) + 3'(u_dut.fetch_valid_r)) <= 3'd2));

  h_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_r == OPEN_W'(u_dut.count_r) + lasts_pending);

  h_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_lines_ok &&
      ((u_dut.count_r == '0) ? (u_dut.offset_r == '0) : (u_dut.offset_r <= (head_last - head_first))));

  // Each beat past the RAM is followed by the next beat of its line, or by
  // the first beat of another line after its last beat
  for (genvar entry = 0; entry < SEQ; entry++) begin : g_seq
    view_t follower;

    assign follower = (entry + 1 < SEQ) && seq[(entry+1)%SEQ].valid ? seq[(entry+1)%SEQ] : ram_view;

    h_follow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !seq[entry].valid ||
        (seq[entry].last ? (!follower.valid || follower.first) :
         (follower.valid && !follower.first && (follower.number == seq[entry].number + 2'd1) &&
          (follower.index == seq[entry].index) && (follower.count_m1 == seq[entry].count_m1))));

    h_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !seq[entry].valid ||
        ((seq[entry].number <= line_last[entry]) && (seq[entry].count_m1 <= line_last[entry]) &&
         (seq[entry].first == (seq[entry].number == (line_last[entry] - seq[entry].count_m1)))));

    h_watch_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(watch_in_r && seq[entry].valid && (lasts_before[entry] == ahead_r)) ||
        ((seq[entry].index == watch_index_r) && (seq[entry].data == watch_data_r[seq[entry].number]) &&
         (seq[entry].count_m1 == (watch_last_r - watch_first_r)) &&
         (seq[entry].last == (seq[entry].number == watch_last_r)) &&
         (seq[entry].first == (seq[entry].number == watch_first_r))));
  end

  for (genvar bank = 0; bank < LINE_BEATS; bank++) begin : g_watch_bank
    h_watch_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !watch_in_ram || (bank_sample(
        bank_watch[bank]
    ) == watch_data_r[bank]));
  end

  h_watch_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !watch_in_ram || ((OPEN_W'(ahead_r - lasts_pending) < OPEN_W'(u_dut.count_r)) &&
       (watch_ram_first == watch_first_r) && (watch_ram_last == watch_last_r) &&
       (watch_ram_index == watch_index_r)));

  // A line started in the RAM keeps its index in the index RAM output
  h_index_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((u_dut.count_r != '0) && (u_dut.offset_r != '0)) ||
      (u_dut.u_index_ram.g_array.rd_data_r == head_index));

  h_watch_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(watch_in_ram && (watch_slot == u_dut.head_r) && (u_dut.offset_r != '0)) ||
      (u_dut.u_index_ram.g_array.rd_data_r == watch_index_r));

  h_watch_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !watch_in_r || ((ahead_r == '0) || (watch_next_r == watch_first_r)) &&
      (watch_first_r <= watch_next_r) && (watch_next_r <= watch_last_r));

  h_watch_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(watch_in_r && (ahead_r == '0)) ||
      (seq[0].valid ? (seq[0].number == watch_next_r) : (ram_view.number == watch_next_r)));

endmodule
