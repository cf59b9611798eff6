# Duddon-BSC

Duddon-BSC is a block-sorting compression engine in SystemVerilog. It sorts
each block of 1 KiB to 16 MiB by a limited context of order 1 to 8 with
four-lane radix passes, recodes the result by move-to-front with zero runs, and
codes it with an adaptive binary range coder. It has one 256-bit AXI4 master,
one AXI4-Lite register port and one interrupt, and it only compresses.

```
             AXI4-Lite                                   o_irq
                 |                                         ^
        +--------v-----------------------------------------+------+
        | dbs_csr, dbs_job_queue: registers, descriptor and        |
        | completion rings, abort, halt                            |
        +--------+------------------------------------------------+
                 | jobs                      completions ^
        +--------v-------------------------------------------------+
        | dbs_block_sched, dbs_stream_writer: block pipeline,      |
        | two block slots, headers, substream copy                 |
        +----+---------------------------+------------------------+
             | sort block j+1            | code block j
   +---------v-----------------+   +-----v--------------------------+
   | dbs_sort_engine           |   | dbs_code_lane x4               |
   |  dbs_key_former    x4     |   |  dbs_mtf_rle                   |
   |  dbs_scatter_lane  x4     |   |  dbs_range_coder               |
   |  dbs_sort_ctrl            |   +-----+--------------------------+
   +---------+-----------------+         |
             |                           |
        +----v---------------------------v-------------------------+
        | dbs_mem_master: 10 read streams, 10 write streams        |
        +----------------------------+-----------------------------+
                                     | AXI4, 256-bit
```

## Features

- Limited-order sort transform of order 1 to 8, chosen per job, as least
  significant digit radix passes over four lanes with one byte histogram per
  block. Every phase is padded, so the transform time depends only on the block
  size and the order.
- Move-to-front in the plain or the second-chance variant, chosen per job, with
  zero-run tokens.
- Binary range coder with 99 contexts of 12-bit probabilities, a statistics
  reset rule and exact carry handling, in four coding lanes per block.
- Sorting of block j+1 overlaps coding of block j, also across jobs.
- A 64-entry descriptor ring and a 64-entry completion ring in memory, abort
  per job, halt with an idle status, errors charged to the job that caused
  them.
- The container format, the register map and the microarchitecture are in
  doc/specification.rst, doc/interface.rst and doc/design.rst. The register
  header for software is include/dbs_regs.h.

## Layout

The repository is laid out as given in the following table.

| Folder | Contents |
|---|---|
| rtl/ | The RTL, with rtl/dbs_top.f (simulation and lint) and rtl/dbs_top_asap7.f (ASAP7 mapping) |
| dv/model/ | C reference model over DPI-C, with the decoder and the inverse transform |
| dv/bfm/, dv/tb/ | AXI4 memory and AXI4-Lite bus-functional models, top-level testbench and tests |
| dv/unit/ | Testbenches of the common modules, the memory master, the sort engine, the coding lane and the scheduler |
| dv/gate/ | Gate-level runs of the synthesized netlist |
| dv/mutants/ | Mutant table, the scripts that draw and run it, and the miters of the read stream and the block scheduler |
| formal/ | SymbiYosys jobs and the coverage flow |
| syn/ | Elaboration checks, ASAP7 synthesis, timing and layout configuration, and the layout report |
| doc/ | Specification, interface, microarchitecture, design review, known issues |

## Use

The test command of the repository is the following sequence of make calls.
CI runs it through `.ci/run`, with `-j` set to the number of cores, and prints
the wall and CPU time of each call at the end.

```
make lint
make test COVERAGE=1
make coverage
make elab
make formal
make mutants
```

Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with the bitwuzla and
yices solvers, eqy, GNU make 4.4, Python 3 and a C compiler are needed.
`.ci/run` checks them and installs the Debian packages that are missing.

With COVERAGE=1 every Verilator test build counts lines, branches and the cover
points of the test plan (formal/dbs_cover_bind.sv), and every test run writes
its own data file to build/coverage/dat. The top-level tests share one build,
in which the second engine is clocked only for the tests that use it. make
coverage merges the data with verilator_coverage. It takes a test's data only
when the test passed with COVERAGE=1 after the last change of any tracked file,
runs the other tests again, and fails on a test that still has no such run,
below 90% of the lines or of the branches of rtl/, on a waiver without a
reason (formal/coverage_waivers.txt) or on a cover point that was not hit.

The long measurements are kept out of CI and run by their own targets, which
are listed in the following table.

| Make target | Runs |
|---|---|
| `make test-top-perf` | transform_time at 1 MiB and order 4 with the spread at 64 KiB, and coder_rate at 1 MiB, at the top level |
| `make test-sort-perf` | 1 MiB blocks at orders 4 and 8 and a 16 MiB block at order 2 on the sort engine |
| `make ratio` | compressed size of the 4 MiB block set against bz2 level 9, on the model |
| `make test-throughput` | throughput_mib and throughput_two_mib, one job of four 1 MiB blocks of text at order 4 on one and on two instances |
| `make test-ratio-top` | ratio_text and ratio_log, one 4 MiB block each of the text and log set at order 6, compared with bz2 level 9 |
| `make test-max-block` | max_block and max_block_zero, one 16 MiB block of text and one of zero bytes at order 2 |
| `make test-top-load` | sort_load_full, ramp blocks of 1, 1,024, 1,536, 2,044 and 2,048 bytes at orders 1, 4 and 8, each sorted against the substream copy of a 256 KiB block of random bytes, at the top level |
| `make formal-long` | the flush FIFO proof at the shipped 256 lines, the scatter lane byte checks with free handshakes to 22 cycles, and the block scheduler progress proof |

The formal jobs outside CI gave the results of the following table. Each was
run on its own by make build/formal/<job>.result, on this revision's RTL, on a
machine of eight cores that was also running a layout on five threads.

| Job | Property | Engine and depth | Result |
|---|---|---|---|
| dbs_flush_fifo_full | lines leave the flush FIFO once each and in order, at the shipped 256 lines and 21-bit line indices | k-induction, depth 3 | passes, 75 s, 74 CPU-seconds |
| dbs_scatter_lane_stalls | no byte outside its buckets, none twice, every byte by the end of the pass, four buckets, free record and write handshakes | bounded, 22 cycles from reset | passes, 123 s, 121 CPU-seconds |
| dbs_block_sched_progress | the scheduler makes a unit or completion handshake at least every 20 cycles while it holds a job, with units, job queue and memory answering within 2 cycles and each unit's memory streams settling within 2 cycles of its result | k-induction, depth 24, and a cover of two completions at depth 30 | passes, 87 s, 123 CPU-seconds |

## Measured results

The measured results are given in the following table, each with the make
target that measured it. Every target is the requirements' figure.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Transform time, 1 MiB block, order 4, memory of 200-cycle latency | at most 1.5 cycles per byte | 1,151,745 cycles, 1.098 cycles per byte, equal to T(n, k) of the specification | `make test-sort-perf` |
| Transform time at the top level, 1 MiB block, order 4 | at most 1.5 cycles per byte | 1,151,745 cycles, 1.098 cycles per byte, equal to T(n, k) | `make test-top-perf` (transform_time) |
| Transform time spread across random, constant, ramp, periodic and text data, 1 KiB and 64 KiB at orders 1, 4 and 8 | at most 2% | 0.000% (every block took exactly T(n, k)) | `make test-sort` (group 10, 64 KiB with text), `make test-top` (timing_spread, 1 KiB and 64 KiB without text) |
| Transform time spread at the top level, 64 KiB, order 4 | at most 2% | 0.000% | `make test-top-perf` (transform_time) |
| Coder throughput on the generated text at order 4, top level, 1 MiB | at least 0.5 bytes per cycle | 1.012 bytes per cycle (1,036,165 cycles) | `make test-top-perf` (coder_rate) |
| Compressed size at order 6, 4 MiB blocks, generated text and log set (8 MiB each), model | at most 110% of bz2 level 9 | 94.45% | `make ratio` |
| Compressed size at order 6, one 4 MiB block each of the text and log set, RTL top level | at most 110% of bz2 level 9 | 94.39% (text 93.76%, log 95.61%), each stream equal to the model's | `make test-ratio-top` |
| Transform time of short blocks sorted against a large block's coding and substream copy, memory of 200-cycle latency | equal to T(n, k) | 1 KiB at order 8 during the coding, 1 KiB at order 1 and 2,044 bytes at order 4 during the copy of a 32 KiB random block, each exactly T(n, k), other streams at most 8 write bursts | `make test-top` (sort_load) |
| The same for 1, 1,024, 1,536, 2,044 and 2,048 bytes at orders 1, 4 and 8 during the copy of a 256 KiB random block | equal to T(n, k) | all 15 blocks and the block sorted during the coding exactly T(n, k), other streams at most 11 write bursts | `make test-top-load` (sort_load_full) |
| Whole-engine throughput, one job of four 1 MiB blocks of text, order 4 | job time within the overlap bound of doc/design.rst section 4 | 5,676,013 cycles against a bound of 5,786,040, 0.739 bytes per cycle | `make test-throughput` (throughput_mib) |
| The same job on each of two instances sharing one memory model | job time within the bound per instance | 5,753,542 and 5,751,611 cycles against bounds of 5,865,886 and 5,864,074, 0.729 bytes per cycle each, 1.458 together | `make test-throughput` (throughput_two_mib) |
| Whole-engine overlap, four 16 KiB blocks, order 4, one and two instances | job time within the bound | 241,152 cycles against 247,378, two instances 241,750 and 242,245 | `make test-top` (throughput, throughput_two) |
| One 16 MiB block of zero bytes at order 2, top level | transform time equal to T(n, k) | SORT_CYCLES 9,456,769 = T(n, k), job 13,653,105 cycles | `make test-max-block` (max_block_zero) |
| One 16 MiB block of generated text at order 2, top level | transform time equal to T(n, k) | SORT_CYCLES 9,456,769 = T(n, k), job 30,421,440 cycles against a bound of 30,422,610, stream of 5,947,369 bytes equal to the model's | `make test-max-block` (max_block) |
| Decisions per input byte on the generated text, order 4 | none | 2.26 | `make ratio` |
| Worst setup slack of dbs_top in synthesis, slow corner | 2,780 ps clock | +323.4 ps, 0 of 125,983 endpoints failing, on the revision before the settling streams of the scheduler, and +835.5 ps for dbs_block_sched alone on this revision | `make synth`, `make synth SYNTH_TOP=dbs_block_sched` |
| Mutant table of 32 drawn rows and one fault of the top level (F01) | every row killed, proved equivalent or waived (at most two) | 28 killed, 3 proved equivalent with eqy, 2 proved equivalent by miters, none waived | `make mutants` |
| CI run on a clean clone, eight cores | at most 30 minutes and 90 CPU-minutes | 14.8 minutes and 88.4 CPU-minutes on eight cores with nothing else running, lint, test and elab in 8.5 minutes against the aim of 10. Mutant F01 takes 8.9 CPU-minutes of it, because its change to the top rebuilds the whole top-level model. An earlier revision took 98.8 CPU-minutes on an eight-core Xeon at 2.0 GHz, so a slower machine can pass 90 | `.ci/run` |
| Line and branch coverage of rtl/, unit and top-level tests | at least 90% each, every cover point of the test plan hit | 99.1% of lines (680 of 686), 99.1% of branches (1,021 of 1,030), 10 of 10 cover points | `make coverage` |

The compressed size is checked at the top level as well as on the model. Every
RTL stream of every top-level test is compared byte for byte with the model's
stream for the same input and options, and decoded back to its input by the
model's decoder. Every long run of the table was made on this revision's RTL.
make test-sort-perf and make test-max-block gave the figures of the table
again in 6.7 and 50.4 CPU-minutes, at a peak of about 1.6 GB per simulation.
Those two runs, make test-top-perf, make test-throughput,
make test-ratio-top (25.5 CPU-minutes) and make test-top-load (20.1) were
made before the register port checker gained its checks of responses, read
values and o_irq, and before the testbench took its register map from
dv/tb/dbs_tb_regs_pkg.sv. The split of the read side into a core and its
streams was proved equal to the single module by a Yosys equivalence check
that is not part of the tree.

Every top-level test draws its input data, the memory model's timing and the
register port's delays from TB_SEED (default 1), and random_jobs, desc_random,
back_to_back, unaligned and two_inst also draw their jobs from it. A test runs
on another seed with, for example, `make BUILD=build/s2001 TB_SEED=2001
TB_LOGS=build/s2001/runs build/s2001/runs/random_jobs.result`. Those five
tests on seeds 2001 to 2030, and ring_races, completion_ring_full, slot_reuse and
many_small_after_large on seeds 2001 to 2010, passed all 190 runs on this
revision's RTL, with the register checker of before its new checks.

The transform time T(n, k) per input byte follows from specification section
2.7. It is given in the following table, with the simulated sizes marked.

| Block size | Order 1 | Order 4 | Order 8 | Simulated by |
|---|---|---|---|---|
| 1 KiB | 6.626 | 21.813 | 42.221 | `make test-sort` (group 7), `make test-top` (timing_spread), all three orders |
| 64 KiB | 0.474 | 1.637 | 3.344 | `make test-sort` (groups 7 and 10), `make test-top` (timing_spread), all three orders |
| 1 MiB | 0.323 | 1.098 | 2.289 | order 4 by `make test-sort-perf` and `make test-top-perf`, order 8 by `make test-sort-perf`, order 1 not simulated |
| 16 MiB | 0.313 | 1.065 | 2.223 | not simulated at these orders (`make test-sort-perf` and `make test-max-block` run 16 MiB at order 2) |

Synthesis of the whole design (`make synth`) met 2,780 ps at the slow corner
with no failing endpoint, and so did every unit synthesized on its own. That
run was made before the memory master gave its settling flags and the
scheduler took results by them. On this revision dbs_block_sched alone meets
the clock with +835.5 ps (23,703 cells), and dbs_mtf_rle, dbs_range_coder
and dbs_code_packer, whose RTL is unchanged, meet it with +1,070.6, +853.2 and
+864.8 ps. dbs_mem_write met it with +613.1 ps before the settling flags were
added. The timing step of dbs_mem_read was stopped after 38 minutes at 9 GB,
so that part has no figure. Cells, registers, area and macros per unit
are given in doc/design.rst section 7, from the whole-design run.

## Physical design

The top has about 550,000 cells, far above the 40,000 that one layout run can
take here, so `make pnr` lays out every unit of the top on its own, from the
same syn/config.mk and syn/constraint.sdc, one after the other. The units are
dbs_csr, dbs_job_queue, dbs_key_former, dbs_scatter_lane (with its flush FIFO),
dbs_sort_ctrl, dbs_sort_histogram, dbs_block_sched and dbs_stream_writer. The
memory master and the coding lane are past 40,000 cells and are laid out by
their parts. The read side of the memory master is laid out as
dbs_mem_read_core (arbiters, AR and R registers, the read buffer and the error
queue) and as dbs_mem_read_stream at each of its slot counts
(dbs_mem_read_stream_slots5, _slots2 and _slots1), and its write side as
dbs_mem_write. The coding lane is laid out as dbs_mtf_rle, dbs_range_coder
(with its encoder) and dbs_code_packer. The logic between the parts is not laid
out. In the memory master that is the merge of the two error reports and the
job tracking, and in the coding lane the beat unpacker, the token FIFO and the
lane's block control, about 19,700 of the 62,035 cells of a coding lane
synthesized on its own. Paths that cross between parts are timed only against
the port delays of each part (doc/known_issues.rst K4).

Every port has a minimum and a maximum delay, given relative to the clock at
one register of the unit (doc/interface.rst section 7). The minimum delays, -80
ps on an input and -120 ps on an output, are those of a register peer whose
clock is up to 100 ps from the engine's, and because the units are laid out one
at a time they are also the hold budgets of the connections between units. An
input can change 80 ps before the clock edge at the unit's registers and an
output must hold until 120 ps after it, so most port paths need about 100 ps of
hold delay at the BC corner. The repair adds it as buffers without the flow's
limit of 20% of the cells (syn/pnr_hold.tcl). These buffers add 2 to 108% to
the cells of synthesis, most where the ports are many against the logic (5,656
buffers on 5,209 cells in the 1-slot read stream, 272 on 13,747 in
dbs_mtf_rle). Dies are therefore sized at 25% utilization where syn/config.mk
does not set them. `make pnr` clears the earlier results of each unit before
its run and fails when the flow or the corner step of any unit fails. `make
pnr-report` prints cells, area, setup and hold WNS and TNS at the WC and BC
corners, DRC count and unrouted nets per unit, and fails on a missing report, a
DRC, an unrouted net or a negative slack. Every unit of `make pnr` is given in
the following table, laid out under these budgets (slacks in ps at 2,780 ps,
cells after layout, hold buffers as the repair counts them at clock tree
synthesis and after global routing in its message RSZ-0032).

| Unit | Cells | Hold buffers | Area with macros (um2) | WC setup WNS / TNS | WC hold WNS / TNS | BC setup WNS / TNS | BC hold WNS / TNS | DRC | Unrouted |
|---|---|---|---|---|---|---|---|---|---|
| dbs_csr | 6,126 | 2,439 | 605.0 | +548.5 / 0 | +109.9 / 0 | +856.1 / 0 | +13.5 / 0 | 0 | 0 |
| dbs_job_queue | 16,694 | 6,611 | 1,787.2 | +220.2 / 0 | +95.2 / 0 | +702.2 / 0 | +11.8 / 0 | 0 | 0 |
| dbs_mem_read_core | 24,919 and 16 macros | 6,725 | 6,629.9 | +110.8 / 0 | +104.3 / 0 | +663.9 / 0 | +24.1 / 0 | 0 | 0 |
| dbs_mem_read_stream_slots5 | 11,936 | 5,709 | 1,244.5 | +405.1 / 0 | +103.3 / 0 | +789.4 / 0 | +13.1 / 0 | 0 | 0 |
| dbs_mem_read_stream_slots2 | 11,822 | 5,741 | 1,224.2 | +451.8 / 0 | +105.1 / 0 | +812.6 / 0 | +13.2 / 0 | 0 | 0 |
| dbs_mem_read_stream_slots1 | 11,600 | 5,656 | 1,205.4 | +464.4 / 0 | +104.0 / 0 | +818.5 / 0 | +16.1 / 0 | 0 | 0 |
| dbs_mem_write | 56,445 | 16,210 | 5,842.4 | +188.1 / 0 | +136.3 / 0 | +699.9 / 0 | +19.3 / 0 | 0 | 0 |
| dbs_key_former | 13,662 | 5,139 | 1,454.7 | +371.0 / 0 | +90.9 / 0 | +770.3 / 0 | +7.9 / 0 | 0 | 0 |
| dbs_scatter_lane | 82,821 and 76 macros | 18,546 | 28,524.5 | +14.2 / 0 | +80.8 / 0 | +507.4 / 0 | +1.4 / 0 | 0 | 0 |
| dbs_sort_ctrl | 24,809 and 2 macros | 8,428 | 3,371.7 | +758.1 / 0 | +63.3 / 0 | +1,406.9 / 0 | +4.1 / 0 | 0 | 0 |
| dbs_sort_histogram | 1,251 and 2 macros | 239 | 655.5 | +1,328.5 / 0 | +76.2 / 0 | +1,635.6 / 0 | +15.3 / 0 | 0 | 0 |
| dbs_mtf_rle | 14,907 | 272 | 2,225.8 | +589.6 / 0 | +91.0 / 0 | +874.6 / 0 | +19.0 / 0 | 0 | 0 |
| dbs_range_coder | 11,633 | 372 | 1,584.8 | +424.2 / 0 | +97.3 / 0 | +791.2 / 0 | +16.3 / 0 | 0 | 0 |
| dbs_code_packer | 21,535 | 3,241 | 2,689.2 | +317.2 / 0 | +92.2 / 0 | +745.7 / 0 | +8.8 / 0 | 0 | 0 |
| dbs_block_sched | 39,137 | 12,926 | 4,613.9 | +266.8 / 0 | +57.1 / 0 | +713.8 / 0 | +7.1 / 0 | 0 | 0 |
| dbs_stream_writer | 33,450 | 7,841 | 3,928.5 | +392.3 / 0 | +99.6 / 0 | +782.9 / 0 | +6.5 / 0 | 0 | 0 |

Each row was printed by `make pnr-report` at the end of the last call of `make
pnr` that named the unit in PNR_UNITS. The RTL, constraints and layout settings
of every unit are unchanged since that call. Every unit meets every check at
both corners. The routed dbs_mem_write holds 19,945 buffers that the hold
repair placed against the 16,210 it counted, and dbs_scatter_lane 18,835
against 18,546, so the column can be low by up to a fifth. The other units were
not counted in this way. Transition limits are not part of the check
(doc/known_issues.rst K38). The hold repair aims 20 ps above zero on estimated
parasitics, and 40 ps in dbs_mem_read_core and dbs_scatter_lane and 80 ps in
dbs_mem_write, because routing takes more than 20 ps of hold slack from some of
their paths (HOLD_SLACK_MARGIN in syn/config.mk). With PNR_CORES=6 on a machine
of eight cores that also ran simulations, the flow took 2 minutes of wall time
on dbs_sort_histogram, 5 on dbs_csr, 8 to 14 on each read stream, 10 to 14 on
dbs_job_queue, dbs_key_former, dbs_range_coder and dbs_mtf_rle, 22 on
dbs_code_packer and dbs_mem_read_core, about 19 on dbs_sort_ctrl, about 30 on
dbs_block_sched, 33 on dbs_stream_writer, 97 on dbs_mem_write and 145 on
dbs_scatter_lane. The peak memory was 11.4 GB in dbs_stream_writer and 2.3 to
8.7 GB in each of the other units without sparse rail vias (below).

Detailed routing keeps the DRC data of up to 1,024 finished windows of 4 um at
once, and most of it is the M1 to M2 rail vias, which the platform's grid
places on every 36 nm of the rail overlap. On a die past about 125 um a side
this took the router past the 23 GB of the machine. The units with such dies
(dbs_scatter_lane, dbs_mem_write and dbs_mem_read_core) therefore use the
platform's grid with those vias placed every 0.54 um (syn/config.mk). With it
dbs_mem_read_core routed at a peak of 7.1 GB, dbs_mem_write at 14.9 GB and
dbs_scatter_lane at 19.2 GB. IR drop is not analysed for any unit. Paths to
and from the RAM macros are timed at the macros' typical corner at both
corners (doc/known_issues.rst K37).

The netlist checks of the release are given in the following table. Both were
run on an earlier revision and not repeated on this one, because each needs a
synthesis of the whole of dbs_top. Since then make gate-reset also checks that
the ten handshake outputs are 0 from the first cycle of reset.

| Check | Requirement | Result | Make target |
|---|---|---|---|
| Control outputs of the synthesized dbs_top after reset from X, Icarus Verilog, 400 cycles | every valid, ready and o_irq known from the first cycle after i_rst_n rises, and held at 0 in reset where doc/interface.rst requires it | passes: all 11 outputs known for 400 cycles after reset, the 8 held outputs at 0 in reset | `make gate-reset` |
| Top-level smoke test on the synthesized dbs_top, with the standard cells replaced by their ASAP7 Liberty functions and the macros by the models of rtl/common/asap7, Verilator, one engine | passes | passes: 27,942 cycles, the stream equals the model's and decodes, as in the RTL run | `make gate-test` |

## Known issues

See doc/known_issues.rst.
