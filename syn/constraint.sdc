current_design cv_top

set clk_period 2220
set io_max [expr {$clk_period * 0.30}]
set io_min [expr {$clk_period * 0.05}]

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 20 [get_clocks clk]

set async_inputs [get_ports {rst_ni sup_reset_req_i sys_irq_i*}]
set sync_inputs [remove_from_collection [all_inputs -no_clocks] $async_inputs]

set_input_delay -max $io_max -clock clk $sync_inputs
set_input_delay -min $io_min -clock clk $sync_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# These pins only feed the triplicated two-flop synchronizers, so no path from them is timed.
set_input_delay -max $io_max -clock clk $async_inputs
set_input_delay -min $io_min -clock clk $async_inputs
set_false_path -from $async_inputs
