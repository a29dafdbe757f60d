# Static timing of the synthesized bcf_top at the slow corner (OpenROAD)
set out $::env(SYN_OUT)
set platform $::env(SYN_PLATFORM)
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $::env(SYN_MACROS) {
  read_lef $platform/lef/$macro.lef
}
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $out/bcf_top.v
link_design bcf_top
read_sdc syn/bcf_top.sdc

# Before placement only data pins are timed, because the reset nets are not yet buffered
set sta_recovery_removal_checks_enabled 0

proc section {name} {
  puts "\n== $name"
}

section "constraint checks"
check_setup -verbose -unconstrained_endpoints -no_clock -no_input_delay -no_output_delay -loops \
  -multiple_clock

section "as mapped"
report_worst_slack -max -digits 0
report_tns -max -digits 0

# Yosys leaves high-fanout nets on small drivers. We size drivers and buffer nets by fanout, slew and
# capacitance, as the layout flow does before placement, and repair nothing for timing.
set_max_fanout 16 [current_design]
repair_design -pre_placement

section "worst setup slack"
report_worst_slack -max -digits 0
report_tns -max -digits 0

# Cells by unit instance, the first part of their names; the glue of bcf_top has no prefix
set units [dict create]
foreach cell [get_cells -hierarchical *] {
  set name [get_full_name $cell]
  set cut [string first / $name]
  if {$cut < 0} {
    dict lappend units top $cell
  } else {
    dict lappend units [string range $name 0 [expr {$cut - 1}]] $cell
  }
}

section "unit paths"
foreach unit [lsort [dict keys $units]] {
  puts "unit $unit"
  report_checks -path_delay max -to [dict get $units $unit] -group_path_count 3 -endpoint_path_count 1 \
    -format json
}

# Every endpoint with negative slack, its worst path, up to a limit that the summary reports
section "failing paths"
report_checks -path_delay max -slack_max -0.001 -group_path_count 5000 -endpoint_path_count 1 -format json

# The two loops that must close in one cycle: the link RAM read data feeding its own read address,
# and the spray choice feeding the deficits it compares
proc cells_named {unit pattern} {
  global units
  set found {}
  if {[dict exists $units $unit]} {
    foreach cell [dict get $units $unit] {
      if {[string match $pattern [get_full_name $cell]]} {
        lappend found $cell
      }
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
set link_rams [cells_named u_ing_buf {u_ing_buf/u_links.*u_macro}]
if {[llength $link_rams] > 0} {
  report_checks -path_delay max -from [pins_named $link_rams */rdata_out*] \
    -to [pins_named $link_rams */raddr_in*] -format json
}

section "loop spray_pick"
set pick [cells_named u_spray {u_spray/u_pick.*}]
if {[llength $pick] > 0} {
  report_checks -path_delay max -from $pick -to $pick -format json
}

# Paths between the clocks, timed with the clock groups lifted; the summary checks their endpoints
section "crossings"
unset_clock_groups -asynchronous -name core_apb
foreach {from to} {clk pclk pclk clk} {
  foreach path [find_timing_paths -from [get_clocks $from] -to [get_clocks $to] -group_path_count 1000 \
      -endpoint_path_count 1] {
    puts "crossing $from $to [get_full_name [$path pin]]"
  }
}
section "end"
