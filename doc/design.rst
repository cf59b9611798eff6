===========================================
Duddon-BSC Block-Sorting Compression Engine
===========================================

Microarchitecture
=================

1. Units
========

The engine is built from the units of the following table. Every interface
between them is valid/ready, and its types are defined in the package dbs_pkg.

.. table:: Units

   =================================  ==========================================  ===============
   Unit                               Modules                                     Folder
   =================================  ==========================================  ===============
   Registers and job queue            dbs_csr, dbs_job_queue                      rtl/ctrl
   Memory master                      dbs_mem_master                              rtl/mem
   Sort engine                        dbs_sort_engine, dbs_sort_ctrl,             rtl/sort
                                      dbs_key_former, dbs_scatter_lane
   Coding lanes                       dbs_code_lane, dbs_mtf_rle,                 rtl/code
                                      dbs_range_coder, dbs_range_encoder,
                                      dbs_code_packer
   Block scheduler and stream writer  dbs_block_sched, dbs_stream_writer          rtl/ctrl
   Common modules                     RAM wrappers, FIFOs, arbiter, CRC-32C       rtl/common
   =================================  ==========================================  ===============

The top, dbs_top, instantiates one sort engine with four lanes, four coding
lanes, one stream writer, one scheduler, the job queue, the register file and
the memory master.

2. Memory Master Clients
========================

2.1 Read streams
----------------

A client asks for len bytes from addr (rd_req_t) with valid/ready. The master
accepts a request only while the stream is not busy, that is when all data of
the previous request has been delivered or dropped. It splits the request into
bursts that end at 512-byte boundaries and issues a burst only into a read
buffer slot that the stream holds, so RREADY stays high.

Data returns in address order as beats (rd_data_t). Byte i of a beat is the
memory byte at the beat's aligned address plus i. keep marks the bytes inside
[addr, addr + len), so only the first and the last beat can be partial. last is
set on the final beat of the request, and err is set on every beat of a burst
that returned SLVERR or DECERR.

A pulse on i_rd_cancel ends the request. The master issues no further burst for
it and drops its remaining data. o_rd_busy stays high until every burst already
issued has returned.

The read buffer holds 31 slots of 512 bytes (496 words of 256 bits). The slot
quotas are five for each sort lane, two for each coding lane, two for the copy
and one for the descriptor fetch. Five slots let a sort lane read 8-byte records
at one record per cycle against 200 cycles of latency. With three slots, as
first planned, a lane reached only about 5.7 bytes per cycle, and the passes of
orders 5 to 8 would have run past their padded length.

A request of length zero is accepted and returns no beats. The beats of a burst
are handed out only after its last beat has arrived, so err is set on every beat
of a failing burst. A cancel in the same cycle as an accept cancels that
request.

2.2 Write streams
-----------------

A client hands over a command (wr_cmd_t) and then exactly beats_m1 + 1 data
beats (wr_data_t) with last on the final one. The command address is 32-byte
aligned and the burst stays inside one 128-byte line. Beats are accepted only
after their command, in command order. The strobes can be zero on any beat.

o_wr_resp_valid pulses once per command, in command order, with o_wr_resp_err
set for SLVERR or DECERR. o_wr_inflight counts the commands accepted and not
yet answered.

2.3 Errors and job tracking
---------------------------

Every request and command carries the job context of its job (the ring index
modulo 4). Each error response is reported once on o_err_valid with the job,
stream, address, response code and direction. o_job_busy[j] is high while any
request, burst or undelivered beat of job j is in the master. o_idle is high
when nothing is in flight at all.

3. Unit Commands
================

The sort engine, the coding lanes and the stream writer each take a command and
return a result with valid/ready, and each has an i_stop input. While i_stop is
high, a unit with a command stops issuing requests, cancels its reads, waits for
the responses of the writes it has issued, and returns its result with stopped
set. A unit without a command ignores i_stop. The scheduler holds i_stop until
it has taken the result.

3.1 Sort engine
---------------

A sort command (sort_cmd_t) gives the block's source address, n, k, the two
record arrays and the L buffer. The result (sort_res_t) returns the CRC-32C, the
primary index and the transform cycles, after the last write response of pass 0
and after the padded count of specification section 2.7. o_idle is high when the
engine holds no block and its histogram clear sweep is done.

3.2 Coding lane
---------------

A coding command (code_cmd_t) gives the address and count of the lane's quarter
of L, the move-to-front variant, and the substream address and limit. A count
of zero returns at once with length zero. The result (code_res_t) returns the
substream length and the coding cycles after the last write response. A
substream that would pass its limit stops the lane with overflow set, and no
byte is written past the limit.

3.3 Stream writer
-----------------

The stream writer executes the commands of the following table. The scheduler
checks every command against the destination capacity before it issues it. The
result returns after the last write response of the command.

.. table:: Stream writer commands

   ===============  ===================================================================
   Command          Action
   ===============  ===================================================================
   WCMD_STREAM_HDR  Writes the 16-byte stream header at addr
   WCMD_BLOCK       Copies substreams 1 to 3 from copy_src, copy_src + copy_stride and
                    copy_src + 2 · copy_stride to addr + 32 + sub_len[0], back to back,
                    then writes the 32-byte block header at addr
   WCMD_END         Writes the 8-byte end marker at addr
   ===============  ===================================================================

4. Job Flow
===========

The job queue hands every descriptor to the scheduler in ring order as a job_t.
A job that is invalid or was aborted before it was fetched carries that status
in pre_status and is completed by the scheduler in order without running. The
scheduler returns exactly one completion (cmpl_t) per job, in the same order,
after every write of the job has its response. The queue holds a completion
while the completion ring is full.

The scheduler starts the sort of a block as soon as the sort engine has
returned the block before it and the block's slot is free, and it starts the
coding of a block as soon as the block is sorted and the coding lanes have
returned the block before it. Both conditions for the sort of block j+1 and the
coding of block j hold once block j is sorted and block j-1 has been copied, so
the two run side by side. A job of N blocks therefore takes at most

  T_job = T_0 + sum over j = 0 to N-1 of (S_j + C_j + X_j)
          - sum over j = 1 to N-1 of min(S_j, C_(j-1))

cycles from the write of DQ_PROD to the write response of its completion. S_j
and C_j are the transform and coding times of block j, as reported in
SORT_CYCLES and CODE_CYCLES. X_j is the time from the coding result of block j
to the write response of its block header, which covers the copy of
substreams 1 to 3 through the two read slots of the copy stream. T_0 =
4 · L + 1,024 cycles, with L the memory latency, covers the descriptor fetch,
the stream header, the end marker and the completion, one round trip each, and
the handshakes between units. A scheduler that ran the sort of a block only
after the coding of the block before it would exceed the bound by about the
last sum. The top-level tests throughput and throughput_two check the bound on
four 16 KiB blocks, and make test-throughput checks it on four 1 MiB blocks.

The queue passes an abort to the scheduler as the job context of a job that it
has handed over and whose completion it has not received. The scheduler ignores
an abort for a job whose completion is due. i_halt_abort aborts every job in the
scheduler. A job context is reused only after the job's completion, so at most
four jobs are between the queue and the completion ring at once.

The register file passes the configuration (csr_cfg_t) to the queue and the
scheduler and receives the status (csr_status_t), the interrupt events and, for
the error registers, the ring index of each job context.
