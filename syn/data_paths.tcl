# Setup timing of the synthesized netlist after the floorplan, with the reset tree left out.
# Before placement the reset nets are unbuffered (one driver, thousands of loads), so every
# path from the reset synchronizers is cut here and timed only after layout.
read_db $env(ODB)
foreach lib $env(LIBS) {
  read_liberty $lib
}
read_sdc $env(SDC)
set_false_path -from [get_cells -hierarchical *u_reset_ctrl*]
report_worst_slack -max -digits 2
report_tns -max -digits 2
report_checks -group_path_count 100 -endpoint_path_count 1 -format end -path_delay max
report_checks -path_delay max -digits 2 -fields {fanout}
