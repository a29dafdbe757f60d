# RAM macros in columns, for the flow's MACRO_PLACEMENT_TCL
#
# The fakeram and fakeregfile macros have every signal pin on their left edge, so we place the
# columns in pairs, the left one as drawn and the right one mirrored, with their pins facing the
# channels between the pairs. The standard cells fill the channels. Each macro type starts a new
# column, and macros of one array stay together because they are taken in name order. The core
# width left over after the columns is shared out evenly among the channels.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

# Gaps in microns
set stack_gap $::env(BCF_MACRO_STACK_GAP)
set pair_gap $::env(BCF_MACRO_PAIR_GAP)
set min_channel $::env(BCF_MACRO_MIN_CHANNEL)

# Macros by type, largest first
set types {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  dict lappend types [$master getName] [$inst getName]
}
set type_names [lsort -command {apply {{a b} {
  set area_a [expr {[[[ord::get_db] findMaster $a] getWidth] * [[[ord::get_db] findMaster $a] getHeight]}]
  set area_b [expr {[[[ord::get_db] findMaster $b] getWidth] * [[[ord::get_db] findMaster $b] getHeight]}]
  expr {$area_a < $area_b ? 1 : ($area_a > $area_b ? -1 : [string compare $a $b])}
}}} [dict keys $types]]

# Columns of each type, bottom to top
set columns {}
set column_width 0.0
foreach type $type_names {
  set master [[ord::get_db] findMaster $type]
  set width [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]
  set per_column [expr {int(($core_uy - $core_ly + $stack_gap) / ($height + $stack_gap))}]
  if {$per_column < 1} {
    utl::error FLW 901 "Core is lower than one $type macro."
  }
  # Dictionary order puts g_deep[10] after g_deep[9]
  set names [lsort -dictionary [dict get $types $type]]
  for {set first 0} {$first < [llength $names]} {incr first $per_column} {
    lappend columns [list $width $height [lrange $names $first [expr {$first + $per_column - 1}]]]
    set column_width [expr {$column_width + $width}]
  }
}

# Channels: one left of every pair and one right of the last
set column_count [llength $columns]
set pair_count [expr {($column_count + 1) / 2}]
set channel_count [expr {$pair_count + 1}]
set used [expr {$column_width + ($column_count / 2) * $pair_gap}]
set channel [expr {($core_ux - $core_lx - $used) / $channel_count}]
puts "Macro grid: $column_count columns in $pair_count pairs, channels of [format %.2f $channel] um"
if {$channel < $min_channel} {
  utl::error FLW 902 "Macro channels of [format %.2f $channel] um are under the minimum of $min_channel um."
}

set x $core_lx
set index 0
foreach column $columns {
  lassign $column width height names
  if {$index % 2 == 0} {
    set x [expr {$x + $channel}]
    set orient R0
  } else {
    set x [expr {$x + $pair_gap}]
    set orient MY
  }
  set stack [expr {[llength $names] * ($height + $stack_gap) - $stack_gap}]
  set y [expr {$core_ly + ($core_uy - $core_ly - $stack) / 2.0}]
  foreach name $names {
    place_macro -macro_name $name -location [list $x $y] -orientation $orient
    set y [expr {$y + $height + $stack_gap}]
  }
  set x [expr {$x + $width}]
  incr index
}
