# Static timing of one synthesized unit at the slow corner (OpenROAD), its ports budgeted
set platform $::env(SYN_PLATFORM)
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $::env(SYN_MACROS) {
  read_lef $platform/lef/$macro.lef
}
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
# Yosys names a unit after its first instance, and STA reads the brackets of that name as a bus index
link_design [string map {\[ \\[ \] \\]} $::env(SYN_MODULE)]

# The same constraints as the layout of the unit
read_sdc $::env(SYN_SDC)

# Before placement only data pins are timed, because the reset nets are not yet buffered
set sta_recovery_removal_checks_enabled 0

proc section {name} {
  puts "\n== $name"
}

section "as mapped"
report_worst_slack -max -digits 0
report_tns -max -digits 0

# Yosys leaves high-fanout nets on small drivers. We size drivers and buffer nets by fanout, slew and
# capacitance, as the layout flow does before placement, and repair nothing for timing.
set_max_fanout 16 [current_design]
repair_design -pre_placement
write_verilog $::env(SYN_REPAIRED)

section "worst setup slack"
report_worst_slack -max -digits 0
report_tns -max -digits 0

section "worst hold slack"
report_worst_slack -min -digits 0
report_tns -min -digits 0

section "unit paths"
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -format json

# Every endpoint with negative slack, its worst path, up to a limit that the summary reports
section "failing paths"
report_checks -path_delay max -slack_max -0.001 -group_path_count 5000 -endpoint_path_count 1 -format json

# The loops that must close in one cycle: the link RAM read data feeding its own read address in
# bcf_ing_buf, and the spray choice feeding the deficits it compares in bcf_spray
proc cells_named {pattern} {
  set found {}
  foreach cell [get_cells -hierarchical *] {
    if {[string match $pattern [get_full_name $cell]]} {
      lappend found $cell
    }
  }
  return $found
}

proc pins_named {cells pattern} {
  set found {}
  foreach pin [get_pins -of_objects $cells] {
    if {[string match $pattern [get_full_name $pin]]} {
      lappend found $pin
    }
  }
  return $found
}

section "loop ing_deq"
set link_rams [cells_named {u_links.*u_macro}]
if {[llength $link_rams] > 0} {
  report_checks -path_delay max -from [pins_named $link_rams */rdata_out*] \
    -to [pins_named $link_rams */raddr_in*] -format json
}

section "loop spray_pick"
set pick [cells_named {u_pick.*}]
if {[string match {bcf_spray$*} $::env(SYN_MODULE)] && [llength $pick] > 0} {
  report_checks -path_delay max -from $pick -to $pick -format json
}

# Paths between the clocks, each with its slack against the bound
section "crossings"
if {[llength [get_ports -quiet pclk]] > 0} {
  foreach {from to} {clk pclk pclk clk} {
    foreach path [find_timing_paths -from [get_clocks $from] -to [get_clocks $to] -group_path_count 5000 \
        -endpoint_path_count 1] {
      puts "crossing $from $to [get_full_name [$path pin]] [sta::format_time [$path slack] 0]"
    }
  }
}
section "end"
