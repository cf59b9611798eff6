# =============================================================================
# dbs_mem_read_stream_miter.sby
# Equivalence of a mutated read stream by k-induction
# =============================================================================
# dv/mutants/run.sh puts the product's file and the mutated one, renamed to
# dbs_mem_read_stream_mutant, in build/miter of the mutant's copy. The tasks
# cover the three slot counts of dbs_mem_read: 5 for the sort streams, 2 for
# the code and copy streams and 1 for the descriptor stream.
#
# read_slang defines SYNTHESIS, so the assertions of both copies are left out
# and only the harness's checks count. Memories are mapped to flops, which
# cuts the induction step from about a minute to seconds.

[tasks]
slots5
slots2
slots1

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
slots5: read_slang --top dbs_mem_read_stream_miter -D FORMAL -G SLOT_BASE=0 -G SLOT_COUNT=5 dbs_pkg.sv dbs_ram_1r1w.sv dbs_fifo.sv dbs_mem_read_stream.sv dbs_mem_read_stream_mutant.sv dbs_mem_read_stream_miter.sv
slots2: read_slang --top dbs_mem_read_stream_miter -D FORMAL -G SLOT_BASE=20 -G SLOT_COUNT=2 dbs_pkg.sv dbs_ram_1r1w.sv dbs_fifo.sv dbs_mem_read_stream.sv dbs_mem_read_stream_mutant.sv dbs_mem_read_stream_miter.sv
slots1: read_slang --top dbs_mem_read_stream_miter -D FORMAL -G SLOT_BASE=30 -G SLOT_COUNT=1 dbs_pkg.sv dbs_ram_1r1w.sv dbs_fifo.sv dbs_mem_read_stream.sv dbs_mem_read_stream_mutant.sv dbs_mem_read_stream_miter.sv
prep -top dbs_mem_read_stream_miter
flatten
memory_map
opt -fast

[files]
rtl/pkg/dbs_pkg.sv
rtl/common/dbs_ram_1r1w.sv
rtl/common/dbs_fifo.sv
build/miter/dbs_mem_read_stream.sv
build/miter/dbs_mem_read_stream_mutant.sv
dv/mutants/dbs_mem_read_stream_miter.sv
