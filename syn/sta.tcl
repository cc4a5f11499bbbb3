# OpenSTA setup and hold report of a synthesized netlist at the slow corner (WC), ideal clocks,
# no wire parasitics (before placement).
# Environment: ARD_LIBS (Liberty files), ARD_NETLIST, ARD_TOP, ARD_SDC, ARD_PATHS (number of
# setup endpoints to list).
foreach lib $::env(ARD_LIBS) {
  read_liberty $lib
}
read_verilog $::env(ARD_NETLIST)
link_design $::env(ARD_TOP)
read_sdc $::env(ARD_SDC)

# Report groups only (no effect on slack): register to register, and the paths that start or
# end at a unit port, which the neighbouring unit's logic lengthens at the top level.
set regs [all_registers]
group_path -name reg2reg -from $regs -to $regs
group_path -name in2reg -from [all_inputs] -to $regs
group_path -name reg2out -from $regs -to [all_outputs]
group_path -name in2out -from [all_inputs] -to [all_outputs]

# Leaf cells (standard cells and macros) at every level: a hierarchical netlist keeps its
# kept modules as instances, which are not counted.
puts "ARD cells: [llength [get_cells -hierarchical -filter {is_hierarchical == 0} *]]"
puts "ARD registers: [llength $regs]"
report_wns -digits 1
report_tns -digits 1
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1

foreach group {reg2reg in2reg reg2out in2out} {
  puts "ARD setup group $group"
  report_checks -path_delay max -path_group $group -format full -fields {fanout} -digits 1
}
puts "ARD setup endpoints"
report_checks -path_delay max -group_path_count $::env(ARD_PATHS) -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format end -digits 1
puts "ARD worst hold path"
report_checks -path_delay min -format full -digits 1
