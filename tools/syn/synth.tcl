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
set boundaries {}
set bus_units {}
set in_buses {}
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
    boundary { lappend boundaries {*}[split $value =] }
    buses { lappend bus_units $value }
    inbus { lappend in_buses {*}[split $value =] }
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

# WORST PATHS BY UNIT
foreach {name pattern} $units {
  set cells [get_cells -quiet $pattern]
  if {[llength $cells] == 0} { error "synth.tcl: unit $name matches no cell ($pattern)" }
  report_checks -to $cells -path_count 2 > $out/paths_to_$name.txt
  report_checks -from $cells -path_count 2 > $out/paths_from_$name.txt
}
# PATHS ACROSS UNIT BORDERS
# The worst paths through the named nets of a kept instance, which are its ports and
# a few kept wires, from which the port delays of its own layout are taken. Nets of
# kept modules inside it are left out.
foreach {name instance} $boundaries {
  set nets {}
  foreach net [get_nets -quiet $instance/*] {
    set local [string range [get_full_name $net] [string length $instance/] end]
    if {![string match _* $local] && [string first / $local] < 0} {
      lappend nets $net
    }
  }
  if {[llength $nets] == 0} { error "synth.tcl: boundary $name matches no net ($instance)" }
  set cells [get_cells $instance/*]
  report_checks -through $nets -to $cells -path_count 500 > $out/boundary_in_$name.txt
  report_checks -from $cells -through $nets -path_count 500 > $out/boundary_out_$name.txt

  # the 20 worst endpoints through each bus of named nets, which also finds paths that
  # cross the unit from port to port. The worst alone often stays inside the unit.
  if {$name ni $bus_units} {
    continue
  }
  set buses {}
  foreach net $nets {
    dict lappend buses [regsub {\[\d+\]$} [get_full_name $net] ""] $net
  }
  set report $out/boundary_bus_$name.txt
  close [open $report w]
  dict for {bus members} $buses {
    set channel [open $report a]
    puts $channel "Bus $bus"
    close $channel
    report_checks -through $members -path_count 20 >> $report
  }
}
# PATHS INTO NAMED INPUT BUSES
# For an input whose paths through its net all run outside the unit, the 20 worst
# endpoints inside the unit that the input reaches.
set started {}
foreach {name bus} $in_buses {
  set index [lsearch -exact $boundaries $name]
  if {$index < 0 || $index % 2 != 0} { error "synth.tcl: inbus $name has no boundary" }
  set instance [lindex $boundaries [expr {$index + 1}]]
  set members [get_nets -quiet [list $instance/$bus "$instance/$bus\\\[*\\\]"]]
  if {[llength $members] == 0} { error "synth.tcl: inbus $name matches no net ($instance/$bus)" }
  set report $out/boundary_inbus_$name.txt
  if {$name ni $started} {
    close [open $report w]
    lappend started $name
  }
  set channel [open $report a]
  puts $channel "Bus $instance/$bus"
  close $channel
  report_checks -through $members -to [get_cells $instance/*] -path_count 20 >> $report
}
report_estimate -path_count 4 > $out/estimate.txt
report_memories > $out/memories.txt
write_register_record $out/registers.tsv
write_netlist $out/$top.v
