# ============================================================================
# synth_timing.tcl : setup endpoints of the synthesized netlist
# ============================================================================

# ---- Design -----------------------------------------------------------------
foreach library $::env(CFX_LIBS) {
  read_liberty $library
}
read_verilog $::env(CFX_NETLIST)
link_design $::env(CFX_TOP)
read_sdc $::env(CFX_SDC)

# The reset net has no buffer tree before placement, so its paths say nothing
# about the logic. They are left out of this report only, never the SDC.
set_false_path -from [get_ports rst]

# ---- Reports ----------------------------------------------------------------
puts "CFX_ENDPOINTS_BEGIN"
report_checks -path_delay max -group_path_count $::env(CFX_ENDPOINT_COUNT) \
  -endpoint_path_count 1 -format end
puts "CFX_ENDPOINTS_END"

puts "CFX_PATHS_BEGIN"
report_checks -path_delay max -group_path_count $::env(CFX_PATH_COUNT) \
  -endpoint_path_count 1 -fields {fanout} -digits 1
puts "CFX_PATHS_END"
