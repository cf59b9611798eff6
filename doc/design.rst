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

The queue passes an abort to the scheduler as the job context of a job that it
has handed over and whose completion it has not received. The scheduler ignores
an abort for a job whose completion is due. i_halt_abort aborts every job in the
scheduler. A job context is reused only after the job's completion, so at most
four jobs are between the queue and the completion ring at once.

The register file passes the configuration (csr_cfg_t) to the queue and the
scheduler and receives the status (csr_status_t), the interrupt events and, for
the error registers, the ring index of each job context.

5. Synthesis
============

5.1 Line writes of the scatter lane
-----------------------------------

Each scatter lane gathers its records in a line RAM (u_wc_ram) of 256 lines of
128 bytes, one line per bucket. A record of 1, 2, 4 or 8 bytes lands at an
offset that is a multiple of its size, so stage 1 repeats it over 8 bytes and
the byte enables of stage 3 select the copy that is written. In the ASAP7 build
the line RAM is tiled from 32 fakeregfile_128x64 macros, in two rows of 16
columns of 64 bits. Stage 3 holds one 64-bit copy of the repeated record for
every column (s3_column_r), so each register bit drives the write-data pins of
the two macros of its column and no logic lies between them.

The copies, and the pass registers that the four lanes load with equal values,
carry the keep attribute. Without it Yosys merges identical registers, and one
register bit would drive 32 macro pins, or one set of pass registers the record
logic of all four lanes. A line that a record completes is read in the cycle of that record's
write, and the RAM returns it without the record. The line read stage merges
the record back in from one 64-bit copy under the registered byte enables
(lr_be_r).

5.2 Results
-----------

The whole design meets the 2,780 ps clock at the slow corner in synthesis, with
the figures of the following table (make synth, top dbs_top). The netlist is
timed before placement, so no net carries more buffers than ABC inserts.

.. table:: Synthesis of dbs_top

   =========================  ==============================================
   Figure                     Value
   =========================  ==============================================
   Worst setup slack          +460.8 ps (i_s_axil_wstrb to u_csr)
   Failing endpoints          0 of 125,939
   Total negative slack       0 ps
   Standard cells             547,264
   Registers                  92,005
   Standard cell area         75,120.81 um2
   Macros                     354 fakeregfile_128x64
   Macro area                 97,416.55 um2
   Total area                 172,537.36 um2
   =========================  ==============================================

The worst path inside the sort engine has +991.8 ps, and a scatter lane
synthesized on its own (make synth SYNTH_TOP=dbs_scatter_lane) has +562.2 ps,
at one of its ports.

5.3 Area by unit
----------------

Cells, registers, area and macros of each unit of dbs_top are given in the
following table, from section 6 of the make synth report. A cell that ABC maps
has no hierarchical name and is charged to the unit of the first register or
macro that its output drives.

.. table:: Area by unit

   ======================  =========  =========  ===========  ======  ============
   Unit                    Cells      Registers  Cells (um2)  Macros  Macros (um2)
   ======================  =========  =========  ===========  ======  ============
   u_sort_engine             160,911     25,858    21,637.94     338    93,013.54
   u_mem_master              102,630     15,444    13,308.06      16     4,403.01
   g_code[0].u_code_lane      57,956     10,271     8,184.42       0         0.00
   g_code[1].u_code_lane      57,573     10,241     8,159.74       0         0.00
   g_code[2].u_code_lane      58,244     10,239     8,190.88       0         0.00
   g_code[3].u_code_lane      57,905     10,241     8,179.82       0         0.00
   u_block_sched              21,004      4,093     3,116.49       0         0.00
   u_stream_writer            19,246      3,838     2,779.21       0         0.00
   u_job_queue                 9,134      1,433     1,218.26       0         0.00
   u_csr                       2,599        347       341.43       0         0.00
   dbs_top itself                 62          0         4.55       0         0.00
   ======================  =========  =========  ===========  ======  ============

The sort engine is the largest unit, with 338 of the 354 macros and 29% of the
cell area. The four coding lanes together take 44% of the cell area and the
memory master 18%. The parts of the sort engine are given in the following
table.

.. table:: Area of the sort engine

   ===============================  =========  =========  ===========  ======  ============
   Part                             Cells      Registers  Cells (um2)  Macros  Macros (um2)
   ===============================  =========  =========  ===========  ======  ============
   g_lane[0].u_scatter_lane            28,787      5,071     3,856.12      76    20,914.29
   g_lane[1].u_scatter_lane            28,353      5,066     3,821.55      76    20,914.29
   g_lane[2].u_scatter_lane            28,568      5,069     3,844.06      76    20,914.29
   g_lane[3].u_scatter_lane            28,547      5,066     3,837.19      76    20,914.29
   g_lane[0].u_key_former               8,516        871     1,085.89       0         0.00
   g_lane[1].u_key_former               7,161        749       916.73       0         0.00
   g_lane[2].u_key_former               6,862        749       899.25       0         0.00
   g_lane[3].u_key_former               6,899        749       899.88       0         0.00
   u_ctrl                              12,025      1,780     1,784.77       2       550.38
   16 histogram sections (total)        5,193        688       692.52      32     8,806.08
   ===============================  =========  =========  ===========  ======  ============

Each scatter lane holds 76 macros: 32 for its line RAM, 42 for its flush FIFO
and 2 for its pointer table. The four lanes hold 86% of the macro area of the
design, and 1,024 of each lane's registers are the column copies of section
5.1.
