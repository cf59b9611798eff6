# =============================================================================
# dbs_skid.sby
# Skid buffer order, loss and duplication
# =============================================================================
# Full proof (abc pdr, unbounded) at a width of 4 bits.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top dbs_skid_formal -D FORMAL -G WIDTH=4 dbs_skid.sv dbs_skid_formal.sv
prep -top dbs_skid_formal
memory_map
opt -fast

[files]
rtl/common/dbs_skid.sv
formal/dbs_skid_formal.sv
