# =============================================================================
# dbs_job_queue.sby
# Job order, one completion write per job, completion ring room
# =============================================================================
# prove: full proof (smtbmc k-induction, depth 4) with the package as shipped,
#        64-entry rings and 16-bit indices. The scheduler, the memory master
#        and the register file are free inputs under the rules of their
#        interfaces.
# reach: cover run (depth 40) with the rings cut to eight entries, showing a
#        completion held on a full ring and a completion written after the
#        ring index wrapped, so the proof is not vacuous.

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 40

[engines]
prove: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
read_slang --top dbs_job_queue_formal -D FORMAL dbs_pkg.sv dbs_ram_1r1w.sv dbs_fifo.sv dbs_job_queue.sv dbs_job_queue_formal.sv
prep -top dbs_job_queue_formal
flatten
opt -fast
memory_map
opt -fast

[files]
prove: rtl/pkg/dbs_pkg.sv
reach: build/formal/pkg_ring/dbs_pkg.sv
rtl/common/dbs_ram_1r1w.sv
rtl/common/dbs_fifo.sv
rtl/ctrl/dbs_job_queue.sv
formal/dbs_job_queue_formal.sv
