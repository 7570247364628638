# Setup timing of the synthesized netlist after the floorplan, with the reset tree left out.
# Before placement the reset nets are unbuffered (one driver, thousands of loads), so every
# path through them is cut here and timed only after layout. The database is flat, where each
# net takes its name in cv_top. The port gate (rst_gate_n) stays timed.
read_db $env(ODB)
foreach lib $env(LIBS) {
  read_liberty $lib
}
read_sdc $env(SDC)
set reset_nets [get_nets -quiet {rst_por_n rst_sys_n}]
if {[llength $reset_nets] != 2} {
  puts "data_paths: reset nets rst_por_n and rst_sys_n not found"
  exit 1
}
set_false_path -through $reset_nets
report_worst_slack -max -digits 2
report_tns -max -digits 2
report_checks -group_path_count 100 -endpoint_path_count 1 -format end -path_delay max
report_checks -path_delay max -digits 2 -fields {fanout}
