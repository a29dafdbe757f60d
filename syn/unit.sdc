# Timing constraints of one unit of bcf_top, times in picoseconds

set core_period 2222
# The fastest pclk of the specification (200 MHz)
set apb_period 5000

create_clock -name clk -period $core_period [get_ports clk]

# Ports of each clock. Only bcf_regs has pclk, and its APB ports and bridge_rst_n run on it.
set has_apb [expr {[llength [get_ports -quiet pclk]] > 0}]
set core_ports {}
set apb_ports {}
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name in {clk pclk} || [get_property $port direction] in {power ground}} {
    continue
  } elseif {$has_apb && ([string match p* $name] || $name eq "bridge_rst_n")} {
    lappend apb_ports $port
  } else {
    lappend core_ports $port
  }
}

# The clock pin of the first flip-flop of a clock by name. Any flip-flop would do, because the tree
# brings the clock to all of them within its skew.
proc reference_pin {clock} {
  set pins {}
  foreach pin [all_registers -edge_triggered -clock $clock -clock_pins] {
    if {[string match *DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
      dict set pins [get_full_name $pin] $pin
    }
  }
  if {[dict size $pins] == 0} {
    error "no flip-flop on $clock to measure the port budgets from"
  }
  return [dict get $pins [lindex [lsort [dict keys $pins]] 0]]
}

# Inputs arrive and outputs are needed a third of the period from the clock edge, which leaves the
# rest for the wires and glue between units. The 20 ps minimum delays are the hold budget.
#
# The delays count from the clock at a flip-flop of the unit (-reference_pin), because at the top the
# balanced tree brings the same insertion delay to the neighbouring units. The pin follows the tree's
# delay at each corner, where a clock latency set here would be one value for both.
proc budget_ports {clock period ports} {
  set reference [reference_pin $clock]
  set inputs {}
  set outputs {}
  foreach port $ports {
    if {[get_property $port direction] eq "input"} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock -reference_pin $reference -max [expr {$period / 3.0}] $inputs
    set_input_delay -clock $clock -reference_pin $reference -min 20 $inputs
    set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock -reference_pin $reference -max [expr {$period / 3.0}] $outputs
    set_output_delay -clock $clock -reference_pin $reference -min 20 $outputs
    set_load 3.9 $outputs
  }
}

budget_ports clk $core_period $core_ports

# The clock crossings of bcf_regs, bounded as in the constraints of bcf_top
if {$has_apb} {
  create_clock -name pclk -period $apb_period [get_ports pclk]
  budget_ports pclk $apb_period $apb_ports
  set_max_delay -ignore_clock_latency [expr {2 * $core_period}] -from [get_clocks pclk] -to [get_clocks clk]
  set_max_delay -ignore_clock_latency [expr {2 * $apb_period}] -from [get_clocks clk] -to [get_clocks pclk]
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]
}
