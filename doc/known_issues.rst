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
   * - K1
     - The coverage target is not run in CI, and make coverage fails on two of
       the test plan's cover points (a block shorter than its order, the
       statistics reset) that the measured run did not hit.
     - Measured on the unit testbenches and 13 of the top-level tests: 98.9%
       of lines and 98.7% of branches of rtl/, with 15 waivers, each with its
       reason. The run doubles the test time, so it was left out of CI. The
       64-write limit of the memory master is proven only on a reduced
       package to depth 14, and no formal property covers the scatter lane.
   * - K2
     - Test ring_races checks that a write-one-to-clear of IRQ_STATUS.DONE
       racing new completions was seen with both outcomes. At seed 1 it is,
       and at seed 2 the run does not reach both outcomes and reports a
       failure.
     - The race is timed by random delays. The outcome that was reached was
       correct at every seed run (1, 2 and 3).
   * - K3
     - The mutant table is run by CI (make mutants), and its survivors have
       not yet been analysed.
     - The table was drawn and committed before any run. Survivors will get a
       new test or an equivalence proof.
   * - K4
     - The whole design misses 2,780 ps by 410 ps in synthesis (make synth),
       on 132 endpoints of the scatter lane's write-combining line path, and
       make pnr has routed only dbs_key_former.
     - Every failing path runs into the 1,024-bit line net that feeds 32
       macro write-data pins, which is not buffered before placement. The
       lane alone meets timing at +298 ps after floorplan sizing. Every other
       unit has at least +443 ps in the top. At 541,483 cells the top can be
       laid out only unit by unit.
   * - K5
     - Pin polarity and hold behaviour of the ASAP7 fakeram and fakeregfile
       macros are assumed (active-high enables, write mask 1 writes, output
       held while not enabled).
     - The platform's Liberty files do not state them, and the platform's own
       Verilog models are not usable, so the project's models in
       rtl/common/asap7 follow these assumptions.
   * - K6
     - The statistics reset never fires on the generated text and log set at
       orders 4 and 6.
     - Only synthetic quarters that switch from text to random data exercise
       it (test-model, test-code). The rule is as specified.
   * - K7
     - A record whose output slot would be at or past n is dropped by the
       scatter lane without an error.
     - This can only happen if the source changes between the pre-read and the
       record phase, or after a read error, which the scheduler already ends
       with a stop.
   * - K8
     - The coding lane testbench reads design internals to get the reset token
       index and the decision count, and no test drives read or write error
       flags into a coding lane.
     - Errors reach the lane only as a stop from the scheduler, which the
       top-level slverr and decerr tests cover.
   * - K9
     - test-sort-perf (1 MiB at orders 4 and 8, 16 MiB at order 2) is not run
       in CI.
     - It takes about 20 minutes of one core. CI measures the 1 MiB order 4
       transform at the top level (test-top transform_time).
   * - K10
     - The written-once check of the top-level testbench counts all passes on
       one array together, so a byte written twice by one pass and missed by
       another pass on the same array would cancel out.
     - test-sort checks every pass's output array on its own and would catch
       it at the unit level.
   * - K11
     - The rule that a register read and write accepted in the same cycle are
       ordered read first is not tested at the top level.
     - It was checked only by a development testbench of the register file
       that is not part of the suite.
   * - K12
     - The top-level suite takes about 67 CPU-minutes, and each of its two
       Verilator builds 5 to 9 minutes, so CI runs longer than the half hour
       it aims at.
     - The eight short-block tests alone simulate about 14 million cycles,
       because every pass of a tiny block is padded to about 9,000 cycles.
   * - K13
     - The steady-state throughput of the whole engine on multi-block jobs is
       not yet reported.
     - The transform and coder figures are measured on their own. The
       multi-block tests check the output but print no throughput figure.
   * - K14
     - dbs_key_former and dbs_record_reader carry the same read request and
       cancel logic.
     - It works in both and is tested, but it could be one common module.
