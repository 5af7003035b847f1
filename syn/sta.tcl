read_liberty $::env(STDCELL_LIB)
foreach lib $::env(SRAM_LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN)
read_sdc $::env(SDC)

puts "worst slack [sta::format_time [sta::worst_slack_cmd max] 3]"
puts "Ten worst endpoints"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end
report_checks -path_delay max -fields {slew cap} -digits 3
