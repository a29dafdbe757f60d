# Yosys synthesis of bcf_top for ASAP7, RAMs as macros. Each run synthesizes the units in
# SYN_UNITS (top stands for the glue in bcf_top) and leaves the other units as black boxes, so
# that several runs share the design.

set out $::env(SYN_OUT)
set group $::env(SYN_GROUP)
set mine $::env(SYN_UNITS)
set units {regs ing_seg ing_buf voq_ctl ing_sched spray link ctl egr_reord egr_reasm egr_credit}
set libs [concat {*}[lmap lib $::env(SYN_LIBS) {list -liberty $lib}]]
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}

# Standard cells and macros are black boxes from their Liberty files
foreach lib [concat $::env(SYN_LIBS) $::env(SYN_MACRO_LIBS)] {
  yosys read_liberty -lib -overwrite $lib
}

yosys read_slang -D BCF_RAM_MACROS {*}$::env(SYN_DEFINES) --best-effort-hierarchy --ignore-assertions \
  {*}[concat {*}[lmap list $::env(SYN_LISTS) {list -f $list}]] --top bcf_top
yosys setattr -unset init

# The 12 links are split over several runs, each run keeping the instances in SYN_LINKS. A bracket
# in a selection is a character class, so ? stands for the brackets of g_link[N].
set links [expr {[info exists ::env(SYN_LINKS)] ? $::env(SYN_LINKS) : ""}]
set written {}
foreach unit $units {
  if {$unit eq "link" && $unit in $mine && $links ne ""} {
    for {set index 0} {$index < 12} {incr index} {
      set module "bcf_link\$bcf_top.g_link?${index}?.u_link"
      if {$index in $links} {
        yosys setattr -mod -set keep_hierarchy 1 $module
        lappend written $module
      } else {
        yosys blackbox $module
      }
    }
  } elseif {$unit in $mine} {
    yosys setattr -mod -set keep_hierarchy 1 "bcf_${unit}\$*"
    lappend written "bcf_${unit}\$*"
  } else {
    yosys blackbox "bcf_${unit}\$*"
  }
}
if {"top" in $mine} {
  lappend written bcf_top
}
yosys hierarchy -check -top bcf_top

# The coarse steps of synth, without its check passes, which take most of the run on a design
# this size; check -mapped runs on the netlist at the end
yosys proc
yosys flatten
yosys opt_expr
yosys opt_clean
yosys opt -nodffe -nosdff
yosys fsm
yosys opt
yosys wreduce
yosys peepopt
yosys opt_clean
yosys alumacc
yosys opt
yosys memory -nomap
yosys opt_clean

# Arrays that stay in flops
yosys memory_collect
set report [open $out/memories-$group.txt w]
foreach path [split [string trim [yosys tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  regsub {^\[[0-9.]+\] } $path "" path
  if {$path eq ""} {
    continue
  }
  set index [string first "/" $path]
  set module [string range $path 0 [expr {$index - 1}]]
  set cell [string range $path [expr {$index + 1}] end]
  set width [rtlil::get_param -uint $module $cell WIDTH]
  set size [rtlil::get_param -uint $module $cell SIZE]
  puts $report "memory $module $cell $size $width [expr {$size * $width}]"
}
close $report

yosys opt -fast -full
yosys memory_map
yosys opt -full
yosys techmap
yosys opt -fast
yosys chformal -remove
yosys delete t:\$print
yosys opt -purge

# Flops take the names of the registers they hold, so that paths can be read
yosys rename -wire t:\$_*DFF*

# Flops, then logic mapped for speed at the core clock
yosys dfflibmap -liberty $::env(SYN_DFF_LIB) -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*
yosys opt
yosys setundef -zero
set constr [open $out/abc-$group.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
yosys abc -script $::env(SYN_ABC_SCRIPT) {*}$libs {*}$dont_use -constr $out/abc-$group.constr -D $::env(SYN_PERIOD)
yosys splitnets
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

yosys tee -o $out/check-$group.txt check -mapped {*}$written
yosys tee -o $out/stat-$group.txt stat {*}$libs \
  {*}[concat {*}[lmap lib $::env(SYN_MACRO_LIBS) {list -liberty $lib}]] {*}$written
yosys select {*}$written
yosys write_verilog -selected -noattr -noexpr -nohex -nodec $out/netlist-$group.v
yosys select -clear
