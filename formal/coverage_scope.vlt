// =============================================================================
// coverage_scope.vlt
// Coverage counted on the RTL only
// =============================================================================

`verilator_config

coverage_off -file "*dv/*"
coverage_off -file "*formal/*_sva.sv"
