set clk_period 2220
set io_max [expr {$clk_period * 0.30}]
set io_min [expr {$clk_period * 0.05}]

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 20 [get_clocks clk]

set_input_delay -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# These pins only feed two-flop synchronizers, so no path from them is timed. Inside cv_top the
# units get rst_ni from the reset controller, already synchronized, and a unit laid out alone
# times it like any other input.
set sync_only {sup_reset_req_i sys_irq_i*}
if {$::env(DESIGN_NAME) in {cv_top cv_reset_ctrl}} {
  lappend sync_only rst_ni
}
set sync_ports [get_ports -quiet $sync_only]
if {[llength $sync_ports] > 0} {
  set_false_path -from $sync_ports
}
