// =============================================================================
// coverage.vlt : keep coverage points out of testbench and model code
// =============================================================================

`verilator_config

coverage_off -file "dv/*"
