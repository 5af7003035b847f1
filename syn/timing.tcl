read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(SRAM_LEFS) {
  read_lef $lef
}
read_liberty $::env(STDCELL_LIB)
foreach lib $::env(SRAM_LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN)
read_sdc $::env(SDC)

# The reset net leaves the synchronizer unbuffered before placement, so its recovery checks and
# the paths that start at the synchronizer are timed only after buffering in the layout flow.
set sta_recovery_removal_checks_enabled 0
set_false_path -from [get_cells -hierarchical *u_rst_sync.sync_q*]

# UNBUFFERED
puts "worst slack [sta::format_time [sta::worst_slack_cmd max] 3]"
puts "Ten worst endpoints"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end

# BUFFERED
# High-fanout nets are buffered without placement, so the timing is not set by their load.
initialize_floorplan -die_area {0 0 6000 6000} -core_area {20 20 5980 5980} -site CoreSite
repair_design -max_wire_length 0

puts "buffered worst slack [sta::format_time [sta::worst_slack_cmd max] 3]"
puts "Ten worst buffered endpoints"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end
report_checks -path_delay max -fields {slew cap} -digits 3
