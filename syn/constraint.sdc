set clk_period 2220
set design $::env(DESIGN_NAME)

create_clock -name clk -period $clk_period [get_ports clk]

# PORT CLOCK
# A boundary time from make budgets counts from the clock edge at the flops on both sides of the
# port, because the whole netlist is timed with an ideal clock. A unit laid out alone takes that
# edge from the clock pin of one of its own registers, which stands for its neighbour's flops
# after clock tree synthesis at every corner. Block ports and ports without a boundary time count
# from the edge at the unit's clock pin.
set port_reference {}
if {$design ne "cv_top"} {
  set first {}
  foreach pin [all_registers -clock clk -clock_pins] {
    if {$first eq {} || [string compare [get_full_name $pin] $first] < 0} {
      set first [get_full_name $pin]
      set port_reference $pin
    }
  }
}
proc boundary_delay {direction minmax value port} {
  global port_reference
  if {$port_reference eq {}} {
    set_${direction}_delay -$minmax $value -clock clk $port
  } else {
    set_${direction}_delay -$minmax $value -clock clk -reference_pin $port_reference $port
  }
}

# PORT BUDGETS
# A block port leaves 70 % of the period to the unit. A port between two units takes its
# boundary time from port_budgets.tcl (make budgets): the sender's output must be there by that
# time, and the receiver's input starts from it. A port without an entry (no timed path in the
# whole netlist, negative slack there, or a reset) leaves 45 % to each side, so 10 % stays for
# the wire.
set block_max [expr {$clk_period * 0.30}]
set block_min [expr {$clk_period * 0.05}]
set unit_max [expr {$clk_period * 0.55}]
set unit_min [expr {$clk_period * 0.025}]
set uncertainty 20
set_clock_uncertainty $uncertainty [all_clocks]

set budget_file [file join [file dirname $::env(SDC_FILE)] port_budgets.tcl]
if {$design ne "cv_top" && [file exists $budget_file]} {
  source $budget_file
}

# Ports of each unit that are ports of cv_top. The error interrupt also feeds the replicator, so
# it keeps the tighter budget of a port between units.
array set block_patterns {
  cv_reset_ctrl   {rst_ni sup_reset_req_i}
  cv_lane_ingress {aw* w* ar* rready_i bready_i heartbeat_i halted_i state_rsp_*}
  cv_egress       {m_*}
  cv_replicator   {sys_irq_i lane_*}
  cv_sequencer    {sup_fault_o}
  cv_regfile      {psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i pready_o prdata_o pslverr_o}
}

# Interface ports of a unit laid out alone carry the interface name and a dot, so they are
# never block ports.
proc block_port {design port} {
  global block_patterns
  set name [regsub {\[[0-9]+\]$} [get_full_name $port] ""]
  if {$design eq "cv_top"} {
    return 1
  }
  if {![info exists block_patterns($design)] || [string first . $name] >= 0} {
    return 0
  }
  foreach pattern $block_patterns($design) {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set default_inputs {}
set default_outputs {}
foreach port $inputs {
  set key "$design,[get_full_name $port]"
  if {[block_port $design $port]} {
    set_input_delay -max $block_max -clock clk $port
    set_input_delay -min $block_min -clock clk $port
  } elseif {[info exists boundary($key)]} {
    boundary_delay input max $boundary($key) $port
    boundary_delay input min $unit_min $port
  } else {
    set_input_delay -max $unit_max -clock clk $port
    set_input_delay -min $unit_min -clock clk $port
    lappend default_inputs $port
  }
}

# An output between units must hold its value for the time the next unit's input assumes, so
# its minimum output delay is the negative of that input delay.
foreach port $outputs {
  set key "$design,[get_full_name $port]"
  if {[block_port $design $port]} {
    set_output_delay -max $block_max -clock clk $port
    set_output_delay -min $block_min -clock clk $port
  } elseif {[info exists boundary($key)]} {
    boundary_delay output max [expr {$clk_period - $uncertainty - $boundary($key)}] $port
    boundary_delay output min [expr {-$unit_min}] $port
  } else {
    set_output_delay -max $unit_max -clock clk $port
    set_output_delay -min [expr {-$unit_min}] -clock clk $port
    lappend default_outputs $port
  }
}

# PASS-THROUGH PATHS
# The default budgets leave a signal due from its sender at 45 % of the period and take it at
# the receiver at 55 %. A path from one such port straight to another gets the 10 % between
# them, so that the three units add up to the period. set_max_delay keeps the external delays
# in the path, so the limit adds them to the 10 %.
set pass_window [expr {2 * $unit_max - $clk_period}]
if {[llength $default_inputs] > 0 && [llength $default_outputs] > 0} {
  set_max_delay [expr {2 * $unit_max + $pass_window}] -from $default_inputs -to $default_outputs
}

# CONSTANT PORTS
# Every address on the SRAM word port is 8-byte aligned and lies below the SRAM size, so its low
# three bits and those from log2(SRAM_BYTES) up are zero from both requesters of the word
# arbiter. The whole netlist has no path through them, and case analysis keeps the arbiter laid
# out alone from timing its address multiplexer on those bits.
if {$design eq "cv_word_arb"} {
  set size_bits [expr {int(round(log($::env(SRAM_BYTES)) / log(2)))}]
  foreach port $inputs {
    if {[regexp {^(sequencer|event_log)\.req_addr\[([0-9]+)\]$} [get_full_name $port] -> host bit] &&
        ($bit < 3 || $bit >= $size_bits)} {
      set_case_analysis 0 $port
    }
  }
}

# SYNCHRONIZER INPUTS
# These pins only feed two-flop synchronizers, so no path from them is timed. Inside cv_top the
# units get rst_ni from the reset controller, already synchronized, and a unit laid out alone
# times it as a port between units.
set sync_only {sup_reset_req_i sys_irq_i*}
if {$design in {cv_top cv_reset_ctrl}} {
  lappend sync_only rst_ni
}
set sync_ports [get_ports -quiet $sync_only]
if {[llength $sync_ports] > 0} {
  set_false_path -from $sync_ports
}
