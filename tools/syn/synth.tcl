# ARGUMENTS
set top ""
set out ""
set sdc ""
set lists {}
set defines {}
set keep {}
set units {}
set period ""
set stages ""
set borders {}
set resets {}
set threads 1
foreach {key value} $argv {
  switch -- $key {
    top { set top $value }
    out { set out $value }
    sdc { set sdc $value }
    list { lappend lists $value }
    define { lappend defines $value }
    keep { lappend keep $value }
    unit { lappend units {*}[split $value =] }
    period { set period $value }
    stages { set stages $value }
    border { lappend borders {*}[split $value =] }
    reset { lappend resets $value }
    threads { set threads $value }
    default { error "synth.tcl: unknown argument $key" }
  }
}
foreach name {top out sdc} {
  if {[set $name] eq ""} { error "synth.tcl: $name is missing" }
}
if {![info exists env(FLOW_HOME)]} { error "synth.tcl: FLOW_HOME is not set" }
file mkdir $out

# FILE LISTS
# Only -F, -f and plain file lines occur in the project's lists.
proc expand_list {path relative} {
  set files {}
  set base [file dirname $path]
  set channel [open $path r]
  set lines [split [read $channel] "\n"]
  close $channel
  foreach line $lines {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq "" || [string index $line 0] eq "#"} { continue }
    set words [regexp -all -inline {\S+} $line]
    set flag [lindex $words 0]
    if {$flag eq "-F"} {
      lappend files {*}[expand_list [file join $base [lindex $words 1]] 1]
    } elseif {$flag eq "-f"} {
      lappend files {*}[expand_list [lindex $words 1] 0]
    } elseif {[string index $flag 0] in {- +}} {
      error "synth.tcl: $path: unsupported line '$line'"
    } elseif {$relative} {
      lappend files [file normalize [file join $base $flag]]
    } else {
      lappend files [file normalize $flag]
    }
  }
  return $files
}

set sources {}
foreach list $lists {
  lappend sources {*}[expand_list $list 1]
}

set_thread_count $threads

# LIBRARIES
# Slow corner, regular threshold voltage. The RAM macro comes last because the first
# library sets the time unit.
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
read_liberty \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/fakeram7_2048x39.lib
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# DESIGN
set read_options [list -top $top]
foreach name $defines {
  lappend read_options -define $name
}
read_rtl {*}$read_options {*}$sources
set_design_rules -same_polarity
if {[llength $keep] > 0} {
  set_keep_hierarchy {*}$keep
}
read_sdc -read_dir [file dirname $sdc] $sdc

# BUILD
# With period given, gatesyn builds for that clock and the reports still time against the SDC.
# Built for the SDC clock itself, it trades every picosecond its layout estimate leaves for area,
# and the static timing by wire loads that we report then misses by 300 to 400 ps.
# Stages are kept for the equivalence check of the layout.
set build_options {}
if {$period ne ""} {
  lappend build_options -period $period
}
if {$stages ne ""} {
  lappend build_options -stages $stages
}
synthesize {*}$build_options

# RESULTS
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_checks -path_count 10 > $out/paths.txt
report_checks -path_count 100 -format end > $out/endpoints.txt
report_checks -path_count 50000 -slack_max 0 -format end > $out/violators.txt

# PATHS FROM THE RESETS
# A synchronous reset reaches the data pins of most registers and some outputs, and its
# paths are listed apart, because they rarely show among the worst of the design.
foreach name $resets {
  report_checks -from [get_ports $name] -path_count 2 > $out/paths_from_$name.txt
  report_checks -from [get_ports $name] -path_count 100 -format end >> $out/paths_from_$name.txt
  report_checks -from [get_ports $name] -to [all_outputs] -path_count 20 -format end >> $out/paths_from_$name.txt
}

# WORST PATHS BY UNIT
foreach {name pattern} $units {
  set cells [get_cells -quiet $pattern]
  if {[llength $cells] == 0} { error "synth.tcl: unit $name matches no cell ($pattern)" }
  report_checks -to $cells -path_count 2 > $out/paths_to_$name.txt
  report_checks -from $cells -path_count 2 > $out/paths_from_$name.txt
}
# PINS ACROSS UNIT BORDERS
# For each named net of a kept instance whose leaf pins lie on both sides of its
# border (its ports), the port, its way and the pins outside: the driver of an input,
# the loads of an output. The router's timer reads them from the flat netlist, whose
# names join levels with a period. gatesyn names a port's net after a module kept
# inside the unit when that module alone drives or reads it (u_agu_ops/upd_e2_all_i[0]).
# Such a net keeps that name, and border_budget.py finds the unit's port in the netlist.
proc flat_pin {name} {
  set last [string last / $name]
  return "[string map {/ .} [string range $name 0 [expr {$last - 1}]]]/[string range $name [expr {$last + 1}] end]"
}
foreach {name instance} $borders {
  set report [open $out/border_$name.txt w]
  set count 0
  foreach net [get_nets -quiet $instance/*] {
    set local [string range [get_full_name $net] [string length $instance/] end]
    if {[string match _* [lindex [split $local /] end]]} {
      continue
    }
    set inner {}
    set outer {}
    set way ""
    foreach pin [get_pins -quiet -of_objects $net] {
      set full [get_full_name $pin]
      set inside [string match $instance/* $full]
      if {[$pin is_driver]} {
        set way [expr {$inside ? "out" : "in"}]
      }
      if {$inside} {
        lappend inner $full
      } else {
        lappend outer [list pin [flat_pin $full] [expr {[$pin is_driver] ? "driver" : "load"}]]
      }
    }
    foreach port [get_ports -quiet -of_objects $net] {
      if {[get_property $port direction] eq "input"} {
        set way in
      }
      lappend outer [list port [get_full_name $port] [expr {[get_property $port direction] eq "input" ? "driver" : "load"}]]
    }
    if {[llength $inner] == 0 || [llength $outer] == 0} {
      continue
    }
    if {$way eq ""} {
      set way in
    }
    puts $report [list $local $way $outer]
    incr count
  }
  close $report
  if {$count == 0} { error "synth.tcl: border $name matches no port net ($instance)" }
}
if {[llength $borders] > 0} {
  set loads [open $out/net_loads.txt w]
  foreach net [get_nets *] {
    puts $loads [list [string map {/ .} [get_full_name $net]] [get_property $net capacitance]]
  }
  close $loads
  write_netlist -flat $out/${top}_flat.v
}
report_estimate -path_count 4 > $out/estimate.txt
report_memories > $out/memories.txt
write_register_record $out/registers.tsv
write_netlist $out/$top.v
