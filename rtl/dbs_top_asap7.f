// =============================================================================
// dbs_top_asap7.f
// RTL files of the ASAP7 synthesis build
// =============================================================================

-f rtl/dbs_top.f
rtl/common/dbs_asap7_ram_tile.sv
rtl/common/dbs_asap7_regfile_tile.sv
rtl/common/dbs_asap7_tile_array.sv
