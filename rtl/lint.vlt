// =============================================================================
// lint.vlt
// Lint waivers and their reasons
// =============================================================================

`verilator_config

// The package declares every shared width and field, and not every build uses all of them
lint_off -rule UNUSEDPARAM -file "*dbs_pkg.sv"

// The top's ADDR_W parameter keeps its interface name and shadows the internal width on purpose
lint_off -rule VARHIDDEN -file "*dbs_top.sv" -match "*ADDR_W*"
