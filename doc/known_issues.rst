===========================================
Duddon-BSC Block-Sorting Compression Engine
===========================================

Known Issues
============

1. Open Items
=============

The following table lists every failing test, missed target, feature not yet
built and weakness known at this revision, each with its reason. An item that
is fixed leaves the table.

.. list-table:: Known issues
   :header-rows: 1
   :widths: 6 40 54

   * - ID
     - Item
     - Reason or state
   * - K3
     - Of the 33 mutants of the table, M29, M32 and M33 are equivalent and
       proved so with eqy, and M16 and M10 are proved equivalent by miters
       (make mutants). No row is waived.
     - M16 changes the reset value of first_r in dbs_mem_read_stream, which eqy
       cannot prove because its partitions lose the invariant on busy_r. The
       SymbiYosys miter dv/mutants/dbs_mem_read_stream_miter.sby resets the
       product's and the mutated stream together, drives both with the same
       inputs and proves every output equal by k-induction at depth 2,
       unbounded, for the slot counts 5, 2 and 1 of dbs_mem_read. In make
       mutants it took 18 s of wall time and 11 CPU-seconds. The miter assumes
       that a fetch is granted only to a stream that asks, which
       a_grant_requested of dbs_rr_arb proves. Bounded to 12 cycles and without
       its invariant assertions, the same harness reports a different o_data
       for a mutant that sets first_r on a fetch grant and for one that clears
       it on an accept, so its assumptions are not vacuous, and for M16 once
       the grant rule is left out.

       M10 keeps stopped_r of dbs_sched_code low after a stop in the lane
       command issue cycle. It survives every test of make test-sched, because
       CODE_CYCLES is written only for a kept block. The flag differs at the
       ports of dbs_sched_code, so the miter
       dv/mutants/dbs_sched_code_miter.sby compares two block schedulers, and a
       SystemVerilog configuration places the mutated module in the second one
       only. It proves every output of dbs_block_sched equal by k-induction at
       depth 2, unbounded. Its only assumptions are the reset in the first
       cycle and the same power-up state of both copies, and no input is held
       to its protocol. The invariants state that every register but stopped_r
       is equal in both copies, that the two flags differ only after a stop in
       the issue cycle and, up to the end of that block's coding, only while
       the block's job is stopped, that a block in a slot belongs to a job
       that is held and not yet due, that the sort, coding and writer stages
       agree with the slot states and the lane control, and that every job
       that is due has been fed. Note that the scheduler also reads the
       flag without the job's status in its overflow check, but a stopped job
       keeps its status whatever the cause. In three runs of make mutants on a
       loaded machine the proof took 27 to 31 s of wall time and 20 to 31
       CPU-seconds, and the row no longer runs its test of make test-sched or
       that test's baseline. Run alone in the same way, the test and its
       baseline had taken 228 CPU-seconds, most of it in the baseline's build,
       which a full campaign partly shares with the other rows of make
       test-sched. Outside make mutants, with the invariant on the two flags
       left out, the induction step ends with a different o_code_cycles. A
       bounded run of the same harness over 28 cycles, checked in its last
       cycle only, without the invariants and with the inputs held to a fixed
       scratch layout, the smallest block size, an idle sort engine and no
       abort, memory error, busy context or stopped result, finds o_cmpl,
       o_writer_cmd and six other outputs different for a mutant that sets
       stopped_r at the start of every block, so the miter is not empty. That
       mutant fails the induction step of the full proof.

       M02, M21 and M24 left the table when their lines were removed, and M31
       to M33 were drawn in their place.
   * - K4
     - The logic between the parts of the memory master and of the coding
       lane is not laid out, and paths between these parts, and between them
       and other units, are timed only against each part's port budgets
       (K36).
     - The memory master and the coding lane are past the 40,000 cells that
       one layout run can take here, so make pnr lays them out by their
       parts. README.md (Physical design) lists the logic left out.
   * - K5
     - Pin polarity and hold behaviour of the ASAP7 fakeram and fakeregfile
       macros are assumed (active-high enables, write mask 1 writes, output
       held while not enabled).
     - The platform's Liberty files do not state them, and the platform's own
       Verilog models are not usable, so the project's models in
       rtl/common/asap7 follow these assumptions.
   * - K7
     - A record whose output slot would be at or past n is dropped by the
       scatter lane without an error.
     - This can only happen if the source changes between the pre-read and the
       record phase, or after a read error, which the scheduler already ends
       with a stop.
   * - K8
     - Test abort_at_issue of make test-sched reads the state register of
       dbs_sched_code to confirm that its abort reached the cycle of the lane
       command issue. The range coder's own testbench reads coder internals to
       list its statistics resets. The sort engine testbench reads three
       signals of each scatter lane, to count the cycles in which a flush
       FIFO holds records back and for its time-out report, and the sort
       controller's state register for the same report. The scheduler
       testbench prints its state registers when a job does not complete in
       time.
     - The abort is placed from the sort result handshake at the scheduler's
       ports, but a block dropped before its coding starts shows the same
       ports as a block stopped in the issue cycle. The coding lane testbench
       reads only the lane's ports and drives read and write errors at six
       points of a block. Those other reads of the sort engine and
       scheduler testbenches only feed reports.
   * - K9
     - make test-sort-perf and make test-top-perf are not run in CI, nor are
       the other long targets of README.md (make ratio, test-throughput,
       test-ratio-top, test-max-block, test-top-load and formal-long).
     - They take about 7 and about 13 minutes of one core. CI runs
       transform_time and coder_rate at 16 KiB, which checks SORT_CYCLES
       against T(n, k) and the coder rate, but the 1.5 cycles per byte target
       is defined at 1 MiB and is checked only by make test-top-perf and make
       test-sort-perf. Of the other targets, CI runs the short forms
       throughput, throughput_two and sort_load, and make formal runs the flush
       FIFO and scatter lane proofs at reduced size or depth. The scheduler
       progress proof has no form in CI. The transform time spread at 1 MiB
       is run for random data at orders 4 and 8 and ramp data at order 4 only
       (make test-sort-perf, make test-top-perf), and constant and periodic
       data and order 1 are not run at that size.
   * - K15
     - A start of dbs_read_requester with i_empty low would send its request
       even for a length of zero, which the memory master answers with no
       beat, so the request would stay open.
     - Both users set i_empty for exactly the regions of length zero, and the
       assertion a_empty_for_zero_len in the requester checks this in every
       test that runs it. Its own testbench (make test-common) does not drive
       such a start.
   * - K17
     - The pass tail does not count the write bursts of the coding lanes and
       the substream copy, which share the write port and the 64 outstanding
       write bursts. For blocks below 2,045 bytes its margin therefore rests
       on the rates of those streams.
     - Tests sort_load (make test-top) and sort_load_full (make
       test-top-load) sort ramp blocks of 1 to 2,048 bytes at orders 1, 4 and
       8 while a block of random bytes is coded and while its substreams are
       copied, with the first pass timed to the copy. Every block took exactly
       T(n, k), with at most 4 write bursts held by other streams during the
       coding and 11 during the copy. With the write response latency raised
       from 200 to 260 cycles (make test-top TB_TESTS=sort_load
       TB_TESTS_TWO= TB_ARGS=+load_write_latency=260) the copy held 14
       bursts and a 1 KiB block at order 1 ran 226 cycles past T(n, k),
       which the test reports as a failure. A slower memory may lengthen a
       phase by specification section 2.7, so this shows the margin and is not
       a fault of the design.
   * - K18
     - The scatter lane's write properties (no byte outside its buckets, none
       twice, every byte by the end of the pass) are proven for passes of any
       length only with the package cut to four buckets, 8-line flush FIFOs
       and 6-bit slot numbers. The shipped sizes are not proven.
     - make formal (dbs_scatter_lane_bytes) proves them by k-induction at
       depth 2 with free record and write handshakes, in 57 to 61
       CPU-seconds beside a layout run. Its invariants count the watched
       byte's copies in the write-combining lines, the line stages, the flush
       FIFO and the output queue, and tie them to the bucket pointers. The
       overflow invariant assumes the lane's FIFO reserve of 8 lines. The
       bind file formal/dbs_scatter_lane_sva.sv checks every byte of every
       pass in test-sort and test-top at the shipped sizes.
   * - K20
     - That every job is eventually completed is proven only as bounded
       response of the job queue and of the scheduler, under assumed response
       times of their neighbours. The step from these to completion of every
       job is argued, not proven.
     - make formal (dbs_job_queue, response) proves that, with the memory
       answering within 4 cycles, a completion offered while the ring has room
       is taken and its entry written within 16 cycles each, and a posted
       descriptor with a free context is handed over within 16 cycles. make
       formal-long (dbs_block_sched_progress) proves that the scheduler makes
       a handshake at least every 20 cycles while it holds a job, when the
       units, the job queue and the memory answer within 2 cycles. A job has
       a bounded number of such handshakes, but the bounds are not composed
       into one job time. SymbiYosys's liveness mode needs the suprove engine,
       which is not installed.
   * - K21
     - In every scatter lane the line RAM's write and read address, its
       enables and its write mask reach 16 to 32 macro pins from one register
       or gate, and the flush FIFO's tail_r and head_r reach 42 macros.
     - These nets meet timing in synthesis, but their transitions before
       placement (up to 2,258 ps) are above the macros' 227 ps limit until
       placement buffers them. In the routed lane the address and enable
       pins stay below that limit at both corners, up to 221.7 ps on a write
       address at WC, but at WC 11 write data pins and 12 write mask pins
       are over it, up to 282.1 ps and 231.8 ps, and none at BC. The timer
       applies no transition limit to the macro pins, so make pnr does not
       report them, and the per-column address, enable and mask registers
       have not been added. The finish report of make pnr lists 59 pins of
       the standard cells over their 320 ps limit (K38).
   * - K23
     - On two instances sharing one memory, the transform time of 1 MiB
       blocks at order 4 rose to 1,178,497 cycles, 2.3% above T(n, k)
       (make test-throughput, throughput_two_mib).
     - A phase that runs past its padded count ends when its work is done, as
       specified. The transform time depends only on n and k while the engine
       has the memory of the requirements to itself.
   * - K26
     - The top-level test on the synthesized netlist (make gate-test) is the
       smoke test alone, on one engine, with two-state values, no cell timing
       and none of the RTL units' assertions.
     - Verilator does not finish a build of the netlist with the ASAP7 cell
       models as modules, so Yosys first replaces each standard cell by its
       Liberty function. Verilator copies the logic of a module into every
       instance, so the gate-level testbench holds one engine and the tests
       under +two do not run. X propagation from reset is checked only by
       make gate-reset. The specify blocks are ignored and no SDF is read.
   * - K27
     - Apart from the address range assertions of dbs_ram_1r1w, which every
       formal job that reads the wrapper takes in through DBS_FORMAL_RAM
       (K31), the assertions inside the RTL modules are not part of any
       formal job.
     - read_slang defines SYNTHESIS, so the formal jobs read the RTL without
       its ifndef SYNTHESIS blocks, and it rejects the implications and
       $stable of those blocks as unsupported SVA. Those assertions run in
       simulation only, and the formal harnesses state their own properties.
       A trial run read them through copies of the RTL with the implications
       written out by a script of about 600 lines. With 51 assertions left out
       where k-induction at the task's depth fails on them, and two more
       (K31, and a_dead_slot_job_stopped and a_ok_block_fits of
       dbs_block_sched, which failed because the scheduler harness's sort
       engine could mark a result stopped without a stop request), every job
       passed, at about 2.3 to 3.1 CPU-minutes more for make formal. The
       script and its list of left-out assertions are not part of the tree,
       because they add much tooling for a partial result. Stronger harness
       invariants are needed first. The scheduler harness now follows dbs_sort_ctrl and
       dbs_code_lane in that rule, and make formal (dbs_block_sched) proves
       both scheduler properties, written again as single expressions in the
       harness.
   * - K31
     - The address range assertions of dbs_ram_1r1w can fail only for a RAM
       whose word count is not a power of two. The formal jobs build two such
       RAMs, the read buffer of dbs_mem_read (496 words, 28 in the reduced
       package of its order and reach tasks) and the five-word RAM of the
       ram_d5 task of dbs_fifo.
     - Every job of make formal and make formal-long that reads
       dbs_ram_1r1w.sv defines DBS_FORMAL_RAM. In dbs_mem_write,
       dbs_mem_write_full, dbs_flush_fifo, dbs_scatter_lane,
       dbs_scatter_lane_bytes and the formal-long jobs dbs_flush_fifo_full
       and dbs_scatter_lane_stalls every RAM has a power-of-two word count,
       so Yosys folds the assertions to constants. The FIFOs of
       dbs_range_encoder and dbs_job_queue are built of flops at their
       sizes, and the scheduler jobs hold no RAM. Run one at a time by make
       build/formal/<job>.result beside a layout run, every job passed with
       the define, and the six jobs of make formal that gained it took 139 to
       140 CPU-seconds against 140 without it. The
       assertions are disabled in reset, as the other RTL assertions are, and
       the jobs prove them from a first cycle in reset with a free power-up
       state. Without that qualification they fail in the first cycle of
       reset, where the RAM pointers still hold their power-up values (trial
       of K27). Design section 5.3 gives for every RAM why no word written in
       reset is read after it.
   * - K34
     - The top-level tests run only at ADDR_W = 48, and no test places the
       descriptor or completion ring next to 2^ADDR_W.
     - test-top addr_top places source, destination and scratch ranges on
       both sides of 2^48, and addresses with bits 63 to 48 set, and reads
       back the base registers. make formal (dbs_job_queue) also proves that
       the descriptor's range check takes all 64 bits of its address fields.
       At a smaller width, make formal (dbs_job_queue) proves at
       AXI_ADDR_W = 40 that no descriptor fetch, completion write or job that
       runs reaches 2^40, with the base registers assumed to hold no bit at
       or above it. make elab only elaborates the top at ADDR_W = 40, so no
       test or proof checks the base registers below ADDR_W = 48. The
       testbench's ring addresses are fixed.
   * - K35
     - The ten handshake outputs that are 0 from the first cycle of reset are
       gated by i_rst_n in dbs_top, a path of one gate from an input to an
       output that misses the port hold budgets of interface section 7 by
       about 180 ps at the BC corner.
     - The outputs must be 0 from the first cycle of reset, so the gate
       cannot be registered. The top-level logic of dbs_top is not laid out,
       so no run repairs or checks the path, and interface section 7 asks the
       integrator to add its hold delay. The figure is the 200 ps between the
       earliest input and the output hold less the delay of one gate (an
       AND2x2 into 4 fF, about 20 ps at BC).
   * - K36
     - The connections between the units of dbs_top are timed at layout only
       against each unit's port budgets. For setup the two budgets of a
       connection give each side 1,946 ps (70 % of the period), so a path
       through the output logic of one unit and the input logic of the next
       can meet both and still miss the 2,780 ps period by up to 1,112 ps
       (twice 1,946 ps less the period). For hold each side takes the whole
       100 ps of allowed skew. Timed on single cells of the BC library, the
       two repairs of a connection add about 160 ps of delay, where a
       DFFHQNx1 that launches over a short route at the allowed skew needs
       about 70 ps, so about 90 ps of the padding of each connection is not
       needed.
     - The whole of dbs_top is far past the cells that one layout run can
       take. Setup between units is timed only by make synth of dbs_top,
       with ideal clocks and no wires, whose result README.md gives.
       Timing the routed units together, from an abstract of each and the
       top-level logic, has not been built.
   * - K37
     - Paths to and from the RAM macros are timed with the macros' typical
       delays, setup and hold times at both the WC and the BC corner, so
       their margins at the real corners are not known.
     - The platform gives each fakeram and fakeregfile macro one Liberty
       file, at nominal conditions (0.7 V, 25 C), and syn/config.mk adds
       it to the libraries of both corners.
   * - K38
     - The routed dbs_mem_write has 18 input port nets over the 320 ps
       transition limit at the WC corner, up to 425.7 ps on i_wr_data[439], and
       three of them at BC, up to 336.1 ps. The finish report of the routed
       dbs_scatter_lane lists 59 pins over that limit at WC, up to 398.3 ps,
       and five at BC, all five clock buffer inputs (up to 367.4 ps at WC and
       354.8 ps at BC). make pnr-report does not check transition, capacitance
       or fanout limits, and the finish reports of the other units were not
       kept, so their counts are not known.
     - Each of the nets of dbs_mem_write runs from a pin on the die edge to its
       input buffer, which placement put 118 to 167 um away. Those of the
       scatter lane were not studied. The figures are those of the finish
       report of make pnr (report_check_types -max_slew), which the flow writes
       for every unit. The timing at both corners is computed with these
       transitions.
