// =============================================================================
// tb_sort_mem.sv
// Client-side memory model for the sort testbench
// =============================================================================

module tb_sort_mem
  import dbs_pkg::*;
#(
    parameter int STREAMS = LANES
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic     [STREAMS-1:0] i_rd_req_valid,
    output logic     [STREAMS-1:0] o_rd_req_ready,
    input  rd_req_t  [STREAMS-1:0] i_rd_req,
    output logic     [STREAMS-1:0] o_rd_data_valid,
    input  logic     [STREAMS-1:0] i_rd_data_ready,
    output rd_data_t [STREAMS-1:0] o_rd_data,
    input  logic     [STREAMS-1:0] i_rd_cancel,
    output logic     [STREAMS-1:0] o_rd_busy,

    input  logic     [STREAMS-1:0]               i_wr_cmd_valid,
    output logic     [STREAMS-1:0]               o_wr_cmd_ready,
    input  wr_cmd_t  [STREAMS-1:0]               i_wr_cmd,
    input  logic     [STREAMS-1:0]               i_wr_data_valid,
    output logic     [STREAMS-1:0]               o_wr_data_ready,
    input  wr_data_t [STREAMS-1:0]               i_wr_data,
    output logic     [STREAMS-1:0]               o_wr_resp_valid,
    output logic     [STREAMS-1:0]               o_wr_resp_err,
    output logic     [STREAMS-1:0][WR_CNT_W-1:0] o_wr_inflight
);

  // ---------------------------------------------------------------------------
  // Settings, storage and statistics
  // ---------------------------------------------------------------------------
  int unsigned     latency = 200;
  int unsigned     stall_percent = 0;
  int unsigned     read_slots = RD_QUOTA_SORT;
  int unsigned     seed = 1;
  longint unsigned base = 0;
  byte unsigned    mem                        [];
  byte unsigned    write_count                [];
  longint unsigned bytes_written;
  longint unsigned read_beats;
  longint unsigned write_beats;
  int              errors;

  longint unsigned now;
  int unsigned     random_state;

  function automatic int unsigned random_next();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic bit stall();
    if (stall_percent == 0) return 1'b0;
    return (random_next() % 100) < stall_percent;
  endfunction

  function automatic bit in_range(longint unsigned addr);
    return (addr >= base) && (addr - base < longint'(mem.size()));
  endfunction

  task automatic reseed(int unsigned value);
    random_state = (value == 0) ? 32'h1234_5678 : value;
  endtask

  // ---------------------------------------------------------------------------
  // Read state
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned beat_addr;
    int              beats;
    longint unsigned issued;
    int              arrived;
    int              delivered;
    bit              dropped;
  } burst_t;

  burst_t                        bursts          [STREAMS] [$];
  int                            arrival_order   [      $];
  bit                            active          [STREAMS];
  bit                            cancelled       [STREAMS];
  longint unsigned               req_addr        [STREAMS];
  longint unsigned               req_end         [STREAMS];
  longint unsigned               next_addr       [STREAMS];
  int                            issue_turn;

  // ---------------------------------------------------------------------------
  // Write state
  // ---------------------------------------------------------------------------
  wr_cmd_t                       commands        [STREAMS] [$];
  int                            beat_index      [STREAMS];
  longint unsigned               responses       [STREAMS] [$];
  int                            inflight        [STREAMS];
  logic            [STREAMS-1:0] command_ready_r;
  logic            [STREAMS-1:0] write_stall_r;
  int                            write_lock_r;
  int                            write_turn_r;

  // Write data grant: one beat per cycle over all streams, and a burst keeps
  // the grant until its last beat.
  always_comb begin
    int stream;
    stream          = 0;
    o_wr_data_ready = '0;
    if (write_lock_r >= 0) begin
      o_wr_data_ready[write_lock_r] = !write_stall_r[write_lock_r];
    end else begin
      for (int step = 0; step < STREAMS; step++) begin
        stream = (write_turn_r + step) % STREAMS;
        if ((o_wr_data_ready == '0) && i_wr_data_valid[stream] && command_ready_r[stream] &&
            !write_stall_r[stream]) begin
          o_wr_data_ready[stream] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        bursts[stream].delete();
        commands[stream].delete();
        responses[stream].delete();
        active[stream]     = 1'b0;
        cancelled[stream]  = 1'b0;
        beat_index[stream] = 0;
        inflight[stream]   = 0;
      end
      arrival_order.delete();
      issue_turn = 0;
      now = 0;
      o_rd_req_ready  <= '0;
      o_rd_data_valid <= '0;
      o_rd_busy       <= '0;
      o_wr_cmd_ready  <= '0;
      o_wr_resp_valid <= '0;
      o_wr_resp_err   <= '0;
      o_wr_inflight   <= '0;
      command_ready_r <= '0;
      write_stall_r   <= '0;
      write_lock_r    <= -1;
      write_turn_r    <= 0;
    end else begin
      logic     [STREAMS-1:0] valid_nxt;
      rd_data_t               data_nxt  [STREAMS];
      logic     [STREAMS-1:0] resp_nxt;
      int                     lock_nxt;

      now++;
      lock_nxt = write_lock_r;

      for (int stream = 0; stream < STREAMS; stream++) begin
        data_nxt[stream]  = o_rd_data[stream];
        valid_nxt[stream] = 1'b0;
        resp_nxt[stream]  = 1'b0;

        // Read request
        if (i_rd_req_valid[stream] && o_rd_req_ready[stream]) begin
          if (i_rd_req[stream].len == '0) begin
            $display("MEM ERROR: stream %0d read of length zero", stream);
            errors++;
          end
          active[stream]    = 1'b1;
          cancelled[stream] = 1'b0;
          req_addr[stream]  = longint'(i_rd_req[stream].addr);
          req_end[stream]   = longint'(i_rd_req[stream].addr) + longint'(i_rd_req[stream].len);
          next_addr[stream] = req_addr[stream];
        end

        // Delivered beat
        if (o_rd_data_valid[stream] && i_rd_data_ready[stream] && (bursts[stream].size() != 0)) begin
          bursts[stream][0].delivered++;
          read_beats++;
        end

        // Cancel drops every beat not yet delivered
        if (i_rd_cancel[stream] && active[stream]) begin
          cancelled[stream] = 1'b1;
          foreach (bursts[stream][index]) bursts[stream][index].dropped = 1'b1;
        end

        // Retire bursts at the head
        while ((bursts[stream].size() != 0) &&
               ((bursts[stream][0].delivered == bursts[stream][0].beats) ||
                (bursts[stream][0].dropped && (bursts[stream][0].arrived == bursts[stream][0].beats)))) begin
          void'(bursts[stream].pop_front());
        end
        if (active[stream] && (bursts[stream].size() == 0) &&
            (cancelled[stream] || (next_addr[stream] >= req_end[stream]))) begin
          active[stream] = 1'b0;
        end

        // Write command
        if (i_wr_cmd_valid[stream] && o_wr_cmd_ready[stream]) begin
          if ((i_wr_cmd[stream].addr[BEAT_SHIFT-1:0] != '0) ||
              (3'(i_wr_cmd[stream].addr[LINE_SHIFT-1:BEAT_SHIFT]) +
               3'(i_wr_cmd[stream].beats_m1) > 3'(LINE_BEATS - 1))) begin
            $display("MEM ERROR: stream %0d write command %h outside one line", stream,
                     i_wr_cmd[stream].addr);
            errors++;
          end
          commands[stream].push_back(i_wr_cmd[stream]);
          inflight[stream]++;
        end

        // Write beat
        if (i_wr_data_valid[stream] && o_wr_data_ready[stream]) begin
          if (commands[stream].size() == 0) begin
            $display("MEM ERROR: stream %0d beat without command", stream);
            errors++;
          end else begin
            longint unsigned addr;
            bit              is_last;
            addr = longint'(commands[stream][0].addr) + longint'(beat_index[stream] * BEAT_BYTES);
            is_last = (beat_index[stream] == int'(commands[stream][0].beats_m1));
            if (i_wr_data[stream].last != is_last) begin
              $display("MEM ERROR: stream %0d last flag %0d at beat %0d", stream,
                       i_wr_data[stream].last, beat_index[stream]);
              errors++;
            end
            for (int index = 0; index < BEAT_BYTES; index++) begin
              longint unsigned byte_addr;
              byte_addr = addr + longint'(index);
              if (i_wr_data[stream].strb[index]) begin
                if (!in_range(byte_addr)) begin
                  $display("MEM ERROR: stream %0d write at %h outside memory", stream, byte_addr);
                  errors++;
                end else begin
                  mem[byte_addr-base] = i_wr_data[stream].data[index*8+:8];
                  if (write_count[byte_addr-base] != 8'hFF) write_count[byte_addr-base]++;
                  bytes_written++;
                end
              end
            end
            write_beats++;
            if (is_last) begin
              void'(commands[stream].pop_front());
              beat_index[stream] = 0;
              responses[stream].push_back(now + longint'(latency));
              lock_nxt = -1;
              write_turn_r <= (stream + 1) % STREAMS;
            end else begin
              beat_index[stream]++;
              lock_nxt = stream;
            end
          end
        end

        // Write response
        if ((responses[stream].size() != 0) && (responses[stream][0] <= now)) begin
          void'(responses[stream].pop_front());
          resp_nxt[stream] = 1'b1;
          inflight[stream]--;
        end
      end

      // Burst issue: one per cycle, into a free read slot
      for (int step = 0; step < STREAMS; step++) begin
        int stream;
        stream = (issue_turn + step) % STREAMS;
        if (active[stream] && !cancelled[stream] && (next_addr[stream] < req_end[stream]) &&
            (bursts[stream].size() < int'(read_slots))) begin
          burst_t          burst;
          longint unsigned burst_end;
          burst_end = ((next_addr[stream] >> 9) + 1) << 9;
          if (burst_end > req_end[stream]) burst_end = req_end[stream];
          burst.beat_addr = (next_addr[stream] >> BEAT_SHIFT) << BEAT_SHIFT;
          burst.beats     = int'((burst_end - burst.beat_addr + 31) >> BEAT_SHIFT);
          burst.issued    = now;
          burst.arrived   = 0;
          burst.delivered = 0;
          burst.dropped   = 1'b0;
          bursts[stream].push_back(burst);
          arrival_order.push_back(stream);
          next_addr[stream] = burst_end;
          issue_turn        = (stream + 1) % STREAMS;
          break;
        end
      end

      // Read data channel: one beat per cycle over all streams, in issue order
      if (arrival_order.size() != 0) begin
        int stream;
        stream = arrival_order[0];
        foreach (bursts[stream][index]) begin
          if (bursts[stream][index].arrived < bursts[stream][index].beats) begin
            if (now >= bursts[stream][index].issued + longint'(latency)) begin
              bursts[stream][index].arrived++;
              if (bursts[stream][index].arrived == bursts[stream][index].beats) begin
                void'(arrival_order.pop_front());
              end
            end
            break;
          end
        end
      end

      // Beat presented to each stream
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (o_rd_data_valid[stream] && !i_rd_data_ready[stream] && !cancelled[stream]) begin
          valid_nxt[stream] = 1'b1;
        end else if ((bursts[stream].size() != 0) && !bursts[stream][0].dropped &&
                     (bursts[stream][0].delivered < bursts[stream][0].arrived) && !stall()) begin
          longint unsigned addr;
          addr = bursts[stream][0].beat_addr + longint'(bursts[stream][0].delivered * BEAT_BYTES);
          valid_nxt[stream] = 1'b1;
          data_nxt[stream] = '0;
          for (int index = 0; index < BEAT_BYTES; index++) begin
            longint unsigned byte_addr;
            byte_addr = addr + longint'(index);
            if ((byte_addr >= req_addr[stream]) && (byte_addr < req_end[stream])) begin
              data_nxt[stream].keep[index] = 1'b1;
              if (in_range(byte_addr)) begin
                data_nxt[stream].data[index*8+:8] = mem[byte_addr-base];
              end else begin
                $display("MEM ERROR: stream %0d read at %h outside memory", stream, byte_addr);
                errors++;
              end
            end
          end
          data_nxt[stream].last = (addr + longint'(BEAT_BYTES) >= req_end[stream]);
        end
      end

      for (int stream = 0; stream < STREAMS; stream++) begin
        o_rd_data_valid[stream] <= valid_nxt[stream];
        o_rd_data[stream]       <= data_nxt[stream];
        o_rd_busy[stream]       <= active[stream];
        o_rd_req_ready[stream]  <= !active[stream] && !stall();
        o_wr_cmd_ready[stream]  <= (commands[stream].size() < 4) && !stall();
        command_ready_r[stream] <= (commands[stream].size() != 0);
        write_stall_r[stream]   <= stall();
        o_wr_inflight[stream]   <= WR_CNT_W'(inflight[stream]);
      end
      o_wr_resp_valid <= resp_nxt;
      write_lock_r    <= lock_nxt;
    end
  end

endmodule
