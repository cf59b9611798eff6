# =============================================================================
# dbs_rr_arb.sby
# Arbiter grant rules and bounded wait
# =============================================================================
# Full proof (abc pdr, unbounded) at 3, 4 and 10 requesters. A requester held
# high is granted after at most N-1 grants to others.

[tasks]
n3
n4
n10

[options]
mode prove

[engines]
abc pdr

[script]
n3: read_slang --top dbs_rr_arb_formal -D FORMAL -G N=3 dbs_rr_arb.sv dbs_rr_arb_formal.sv
n4: read_slang --top dbs_rr_arb_formal -D FORMAL -G N=4 dbs_rr_arb.sv dbs_rr_arb_formal.sv
n10: read_slang --top dbs_rr_arb_formal -D FORMAL -G N=10 dbs_rr_arb.sv dbs_rr_arb_formal.sv
prep -top dbs_rr_arb_formal
memory_map
opt -fast

[files]
rtl/common/dbs_rr_arb.sv
formal/dbs_rr_arb_formal.sv
