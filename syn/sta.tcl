# Static timing of the synthesized bcf_top at the slow corner
set out $::env(SYN_OUT)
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

section "worst setup slack"
report_worst_slack -max -digits 0
report_tns -max -digits 0

# Worst paths that end in each unit; every cell inside a unit is a direct child of its instance
section "unit paths"
set units {}
foreach instance [get_cells *] {
  if {[get_property $instance is_hierarchical]} {
    lappend units [get_full_name $instance]
  }
}
foreach unit [lsort $units] {
  puts "unit $unit"
  report_checks -path_delay max -to [get_cells $unit/*] -group_path_count 3 -endpoint_path_count 1 \
    -format json
}
puts "unit top"
set glue {}
foreach instance [get_cells *] {
  if {![get_property $instance is_hierarchical]} {
    lappend glue $instance
  }
}
if {[llength $glue] > 0} {
  report_checks -path_delay max -to $glue -group_path_count 3 -endpoint_path_count 1 -format json
}

# The two loops that must close in one cycle: the link RAM read data feeding its own read address,
# and the spray choice feeding the deficits it compares. Nothing found leaves the section empty.
section "loop ing_deq"
set link_out [get_pins -regexp {u_ing_buf/u_links.*/rdata_out.*}]
set link_in [get_pins -regexp {u_ing_buf/u_links.*/raddr_in.*}]
if {[llength $link_out] > 0 && [llength $link_in] > 0} {
  report_checks -path_delay max -from $link_out -to $link_in -format json
}
section "loop spray_pick"
set pick [get_cells -regexp {u_spray/u_pick\..*}]
if {[llength $pick] > 0} {
  report_checks -path_delay max -from $pick -to $pick -format json
}

# Paths between the clocks, timed with the clock groups lifted, must all end in bcf_regs
section "crossings"
unset_clock_groups -asynchronous -name core_apb
foreach {from to} {clk pclk pclk clk} {
  foreach path [find_timing_paths -from [get_clocks $from] -to [get_clocks $to] -group_path_count 1000 \
      -endpoint_path_count 1] {
    puts "crossing $from $to [get_full_name [$path pin]]"
  }
}
section "end"
