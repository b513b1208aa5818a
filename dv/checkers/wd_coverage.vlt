// ============================================================================
// wd_coverage.vlt  Line coverage of the testbench files turned off
// ============================================================================
`verilator_config

coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/model/*"
coverage_off -file "*dv/checkers/*"
