// =============================================================================
// dbs_stream_writer.sv
// Stream, block header and end marker writer with substream copy
// =============================================================================

module dbs_stream_writer
  import dbs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Commands from the scheduler
    input  logic        i_cmd_valid,
    output logic        o_cmd_ready,
    input  writer_cmd_t i_cmd,
    output logic        o_res_valid,
    input  logic        i_res_ready,
    output writer_res_t o_res,
    input  logic        i_stop,

    // Read stream
    output logic     o_rd_req_valid,
    input  logic     i_rd_req_ready,
    output rd_req_t  o_rd_req,
    input  logic     i_rd_data_valid,
    output logic     o_rd_data_ready,
    input  rd_data_t i_rd_data,
    output logic     o_rd_cancel,
    input  logic     i_rd_busy,

    // Write stream
    output logic                    o_wr_cmd_valid,
    input  logic                    i_wr_cmd_ready,
    output wr_cmd_t                 o_wr_cmd,
    output logic                    o_wr_data_valid,
    input  logic                    i_wr_data_ready,
    output wr_data_t                o_wr_data,
    input  logic                    i_wr_resp_valid,
    input  logic                    i_wr_resp_err,
    input  logic     [WR_CNT_W-1:0] i_wr_inflight
);

  localparam int unsigned BEAT_W = ADDR_W - BEAT_SHIFT;
  localparam int unsigned K_W = BEAT_SHIFT + 1;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_COPY_SETUP,
    ST_COPY_NEXT,
    ST_COPY_REQ,
    ST_COPY_DATA,
    ST_COPY_FLUSH,
    ST_HDR_SETUP,
    ST_HDR_CHUNK,
    ST_HDR_FLUSH,
    ST_DRAIN,
    ST_STOP,
    ST_RESULT
  } state_e;

  // Byte mask of the lanes below a count of 0 to 32
  function automatic logic [STRB_W-1:0] lanes_below(input logic [K_W-1:0] count);
    return ~({STRB_W{1'b1}} << count);
  endfunction

  state_e                       state_r;
  writer_cmd_t                  cmd_r;
  logic                         stop_mode_r;
  logic                         cancel_r;

  logic        [    BEAT_W-1:0] wp_beat_r;
  logic        [BEAT_SHIFT-1:0] wp_off_r;
  logic        [    ADDR_W-1:0] copy_ptr_r;
  logic        [           1:0] lane_r;
  logic        [           1:0] last_lane_r;
  logic        [     LEN_W-1:0] rd_rem_r;
  logic        [BEAT_SHIFT-1:0] rd_skip_r;
  logic                         rd_first_r;
  rd_req_t                      rd_req_r;

  logic                         cmd_take;
  logic                         stop_now;
  logic                         tok_valid;
  logic                         tok_ready;
  logic                         tok_flush;
  logic                         tok_final;
  logic        [    DATA_W-1:0] chunk_data;
  logic        [BEAT_SHIFT-1:0] chunk_skip;
  logic        [       K_W-1:0] chunk_count;
  logic        [       K_W-1:0] chunk_end;
  logic                         chunk_emit;
  logic        [    STRB_W-1:0] chunk_mask_cur;
  logic        [    STRB_W-1:0] chunk_mask_next;
  logic        [BEAT_SHIFT-1:0] chunk_rot;
  logic                         chunk_take;
  logic                         beat_take;
  logic                         beat_last;
  logic        [       K_W-1:0] beat_room;
  logic        [    DATA_W-1:0] hdr_data;
  logic        [       K_W-1:0] hdr_count;
  logic                         drained;

  assign cmd_take = i_cmd_valid && o_cmd_ready;

  // A pending read request is never withdrawn, so stops wait for its handshake
  assign stop_now = i_stop && (state_r != ST_IDLE) && (state_r != ST_COPY_REQ) &&
                    (state_r != ST_STOP) && (state_r != ST_RESULT);

  // ---------------------------------------------------------------------------
  // Headers
  // ---------------------------------------------------------------------------
  always_comb begin
    hdr_data  = '0;
    hdr_count = K_W'(STREAM_HDR_BYTES);
    unique case (cmd_r.kind)
      WCMD_STREAM_HDR: begin
        hdr_data[31:0]  = STREAM_MAGIC;
        hdr_data[39:32] = STREAM_VERSION;
        hdr_data[47:40] = 8'(cmd_r.order);
        hdr_data[55:48] = 8'(cmd_r.block_code);
        hdr_data[63:56] = 8'(cmd_r.mtf_sc);
        hdr_data[95:64] = cmd_r.job_len;
        hdr_count       = K_W'(STREAM_HDR_BYTES);
      end
      WCMD_BLOCK: begin
        hdr_data[31:0]    = 32'(cmd_r.rec.n);
        hdr_data[63:32]   = 32'(cmd_r.rec.primary);
        hdr_data[95:64]   = cmd_r.rec.crc;
        hdr_data[103:96]  = 8'(cmd_r.rec.order);
        hdr_data[111:104] = 8'(cmd_r.rec.mtf_sc);
        hdr_data[119:112] = 8'(LANES);
        for (int q = 0; q < LANES; q++) begin
          hdr_data[128+32*q+:32] = cmd_r.sub_len[q];
        end
        hdr_count = K_W'(BLOCK_HDR_BYTES);
      end
      WCMD_END: begin
        hdr_data[63:32] = cmd_r.block_count;
        hdr_count       = K_W'(END_MARK_BYTES);
      end
      default: begin
        hdr_data  = '0;
        hdr_count = K_W'(STREAM_HDR_BYTES);
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Chunk placement
  // ---------------------------------------------------------------------------
  assign beat_room = K_W'(BEAT_BYTES) - K_W'(chunk_skip);
  assign beat_last = (rd_rem_r <= LEN_W'(beat_room));

  always_comb begin
    tok_valid   = 1'b0;
    tok_flush   = 1'b0;
    tok_final   = 1'b1;
    chunk_data  = hdr_data;
    chunk_skip  = '0;
    chunk_count = hdr_count;
    unique case (state_r)
      ST_COPY_DATA: begin
        tok_valid   = i_rd_data_valid && !i_stop;
        chunk_data  = i_rd_data.data;
        chunk_skip  = rd_first_r ? rd_skip_r : '0;
        chunk_count = beat_last ? K_W'(rd_rem_r) : beat_room;
        tok_final   = beat_last && (lane_r == last_lane_r);
      end
      ST_COPY_FLUSH, ST_HDR_FLUSH: begin
        tok_valid = !i_stop;
        tok_flush = 1'b1;
      end
      ST_HDR_CHUNK: begin
        tok_valid = !i_stop;
      end
      default: begin
        tok_valid = 1'b0;
      end
    endcase
  end

  // Place the chunk at the write pointer, splitting it over two beats at most
  assign chunk_end = K_W'(wp_off_r) + chunk_count;
  assign chunk_emit = chunk_end[BEAT_SHIFT];
  assign chunk_mask_cur = (chunk_emit ? '1 : lanes_below(chunk_end)) & ~lanes_below(K_W'(wp_off_r));
  assign chunk_mask_next = chunk_emit ? lanes_below(K_W'(chunk_end[BEAT_SHIFT-1:0])) : '0;
  assign chunk_rot = wp_off_r - chunk_skip;
  assign chunk_take = tok_valid && tok_ready && !tok_flush;

  assign beat_take = (state_r == ST_COPY_DATA) && i_rd_data_valid && o_rd_data_ready;

  // ---------------------------------------------------------------------------
  // Command sequence
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      stop_mode_r <= 1'b0;
      cancel_r    <= 1'b0;
    end else begin
      cancel_r <= 1'b0;

      if (stop_now) begin
        state_r     <= ST_STOP;
        stop_mode_r <= 1'b1;
        cancel_r    <= o_rd_cancel;
      end else begin
        unique case (state_r)
          ST_IDLE: begin
            if (cmd_take) begin
              stop_mode_r <= 1'b0;
              state_r     <= (i_cmd.kind == WCMD_BLOCK) ? ST_COPY_SETUP : ST_HDR_SETUP;
            end
          end
          ST_COPY_SETUP: state_r <= ST_COPY_NEXT;
          ST_COPY_NEXT: begin
            if (lane_r == '0 || lane_r > last_lane_r) begin
              state_r <= ST_COPY_FLUSH;
            end else if (cmd_r.sub_len[lane_r] != '0) begin
              state_r <= ST_COPY_REQ;
            end
          end
          ST_COPY_REQ: begin
            if (i_rd_req_ready) begin
              state_r <= ST_COPY_DATA;
            end
          end
          ST_COPY_DATA: begin
            if (beat_take && beat_last) begin
              state_r <= ST_COPY_NEXT;
            end
          end
          ST_COPY_FLUSH: begin
            if (tok_ready) begin
              state_r <= ST_HDR_SETUP;
            end
          end
          ST_HDR_SETUP: state_r <= ST_HDR_CHUNK;
          ST_HDR_CHUNK: begin
            if (tok_ready) begin
              state_r <= ST_HDR_FLUSH;
            end
          end
          ST_HDR_FLUSH: begin
            if (tok_ready) begin
              state_r <= ST_DRAIN;
            end
          end
          ST_DRAIN: begin
            if (drained) begin
              state_r <= ST_RESULT;
            end
          end
          ST_STOP: begin
            if (drained && !i_rd_busy && !cancel_r) begin
              state_r <= ST_RESULT;
            end
          end
          ST_RESULT: begin
            if (i_res_ready) begin
              state_r <= ST_IDLE;
            end
          end
          default: state_r <= ST_IDLE;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_take) begin
      cmd_r <= i_cmd;
    end

    if (state_r == ST_COPY_SETUP) begin
      {wp_beat_r, wp_off_r} <= cmd_r.addr + ADDR_W'(BLOCK_HDR_BYTES) + ADDR_W'(cmd_r.sub_len[0]);
      copy_ptr_r            <= cmd_r.copy_src;
      lane_r                <= 2'd1;
      if (cmd_r.sub_len[3] != '0) begin
        last_lane_r <= 2'd3;
      end else if (cmd_r.sub_len[2] != '0) begin
        last_lane_r <= 2'd2;
      end else if (cmd_r.sub_len[1] != '0) begin
        last_lane_r <= 2'd1;
      end else begin
        last_lane_r <= 2'd0;
      end
    end else if (state_r == ST_HDR_SETUP) begin
      {wp_beat_r, wp_off_r} <= cmd_r.addr;
    end else if (chunk_take) begin
      wp_off_r  <= chunk_end[BEAT_SHIFT-1:0];
      wp_beat_r <= wp_beat_r + BEAT_W'(chunk_emit);
    end

    // Skip empty substreams, their areas still count in the stride
    if (state_r == ST_COPY_NEXT && lane_r != '0 && lane_r <= last_lane_r) begin
      if (cmd_r.sub_len[lane_r] == '0) begin
        lane_r     <= lane_r + 1'b1;
        copy_ptr_r <= copy_ptr_r + ADDR_W'(cmd_r.copy_stride);
      end else begin
        rd_req_r.addr <= copy_ptr_r;
        rd_req_r.len  <= cmd_r.sub_len[lane_r];
        rd_req_r.job  <= cmd_r.job;
      end
    end

    if (state_r == ST_COPY_REQ && i_rd_req_ready) begin
      rd_rem_r   <= rd_req_r.len;
      rd_skip_r  <= rd_req_r.addr[BEAT_SHIFT-1:0];
      rd_first_r <= 1'b1;
    end else if (beat_take) begin
      rd_rem_r   <= rd_rem_r - LEN_W'(chunk_count);
      rd_first_r <= 1'b0;
      if (beat_last) begin
        lane_r     <= lane_r + 1'b1;
        copy_ptr_r <= copy_ptr_r + ADDR_W'(cmd_r.copy_stride);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  assign o_cmd_ready = (state_r == ST_IDLE);
  assign o_res_valid = (state_r == ST_RESULT);
  assign o_res.job = cmd_r.job;
  assign o_res.stopped = stop_mode_r;

  assign o_rd_req_valid = (state_r == ST_COPY_REQ);
  assign o_rd_req = rd_req_r;
  // Cancel in the cycle of the stop, unless the last beat is taken then
  assign o_rd_cancel = stop_now && (state_r == ST_COPY_DATA) && !(beat_take && beat_last);

  // Beats left over from a stopped copy are taken and dropped
  assign o_rd_data_ready = (state_r == ST_STOP) ||
                           ((state_r == ST_COPY_DATA) && (i_stop || tok_ready));

  dbs_writer_pack u_pack (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tok_valid    (tok_valid),
      .o_tok_ready    (tok_ready),
      .i_tok_flush    (tok_flush),
      .i_tok_final    (tok_final),
      .i_tok_emit     (chunk_emit),
      .i_tok_rot      (chunk_rot),
      .i_tok_mask_cur (chunk_mask_cur),
      .i_tok_mask_next(chunk_mask_next),
      .i_tok_beat     (wp_beat_r),
      .i_tok_data     (chunk_data),
      .i_job          (cmd_r.job),
      .i_discard      (stop_mode_r),
      .o_drained      (drained),
      .o_wr_cmd_valid (o_wr_cmd_valid),
      .i_wr_cmd_ready (i_wr_cmd_ready),
      .o_wr_cmd       (o_wr_cmd),
      .o_wr_data_valid(o_wr_data_valid),
      .i_wr_data_ready(i_wr_data_ready),
      .o_wr_data      (o_wr_data),
      .i_wr_resp_valid(i_wr_resp_valid)
  );

  // Error responses reach the scheduler through the memory master
  logic unused_inputs;
  assign unused_inputs = ^{i_wr_resp_err, i_wr_inflight, i_rd_data.keep, i_rd_data.last,
                           i_rd_data.err};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [STRB_W-1:0] expected_keep;
  logic [   K_W-1:0] keep_end;

  assign keep_end      = K_W'(chunk_skip) + chunk_count;
  assign expected_keep = lanes_below(keep_end) & ~lanes_below(K_W'(chunk_skip));

  a_rd_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_res_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_valid && !i_res_ready |=> o_res_valid && $stable(
      o_res
  ));

  a_keep_matches_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_take && !i_stop |-> i_rd_data.keep == expected_keep);

  a_last_matches_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_take && !i_stop |-> i_rd_data.last == beat_last);

  a_chunk_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chunk_take |-> chunk_count != '0 && chunk_count <= K_W'(BEAT_BYTES));

  a_no_data_outside_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_data_valid |-> state_r == ST_COPY_DATA || state_r == ST_STOP);

  a_cmd_kind_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_take |-> i_cmd.kind == WCMD_STREAM_HDR || i_cmd.kind == WCMD_BLOCK ||
                   i_cmd.kind == WCMD_END);

  a_inflight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_inflight <= WR_CNT_W'(MAX_WR_OUT));
`endif

endmodule
