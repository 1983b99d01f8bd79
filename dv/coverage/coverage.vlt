// ============================================================================
// coverage.vlt : coverage points on the RTL only
// ============================================================================

`verilator_config

// The testbench, checkers and reference model carry no line or branch points.
// Their cover properties still count, because coverage_off leaves user points.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
