# Reads the flat netlist of make pnr-budget with the net loads of synthesis, and gives
# each port of each layout unit its time in nd_top: the latest arrival at the driver of
# an input, and the earliest required time at the loads of an output, in ps.
set folder $::env(BUDGET_DIR)
set top $::env(BUDGET_TOP)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# DESIGN
foreach name {asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib fakeram7_2048x39.lib} {
  read_liberty $lib_dir/$name
}
read_verilog $folder/${top}_flat.v
link_design $top
read_sdc $::env(BUDGET_SDC)

# NET LOADS
# Synthesis gives each net its pins and the wire of its estimate. Only the wire is
# added here, so the timer sees the loads that the reports of synthesis saw.
set channel [open $folder/net_loads.txt]
set missing 0
while {[gets $channel line] >= 0} {
  lassign $line name load
  set net [get_nets -quiet [string map {\[ \\\[ \] \\\] * \\* ? \\?} $name]]
  if {$net eq ""} {
    incr missing
    continue
  }
  set_load -subtract_pin_load $load $net
}
close $channel
if {$missing > 0} { error "border_times.tcl: $missing nets of net_loads.txt are not in the netlist" }
report_worst_slack -max

# PORT TIMES
proc escaped {name} {
  return [string map {\[ \\\[ \] \\\] * \\* ? \\?} $name]
}
proc vertex_of {kind name} {
  if {$kind eq "port"} {
    set object [sta::get_port_pin [get_ports [escaped $name]]]
  } else {
    set object [get_pins [escaped $name]]
  }
  if {$object eq ""} { error "border_times.tcl: no $kind $name" }
  return [lindex [$object vertices] 0]
}
foreach name [split $::env(BUDGET_UNITS) ,] {
  set channel [open $folder/border_$name.txt]
  set report [open $folder/times_$name.txt w]
  while {[gets $channel line] >= 0} {
    lassign $line port way outer
    set time ""
    foreach item $outer {
      lassign $item kind pin role
      set vertex [vertex_of $kind $pin]
      if {$way eq "in" && $role eq "driver"} {
        set path [sta::vertex_worst_arrival_path $vertex max]
        if {$path ne "NULL"} {
          set time [expr {[$path arrival] * 1e12}]
        }
      } elseif {$way eq "out" && $role eq "load"} {
        set path [sta::vertex_worst_slack_path $vertex max]
        if {$path ne "NULL"} {
          set required [expr {[$path required] * 1e12}]
          if {abs($required) < 1e15 && ($time eq "" || $required < $time)} {
            set time $required
          }
        }
      }
    }
    puts $report [list $port $way [expr {$time eq "" ? "none" : [format %.1f $time]}]]
  }
  close $channel
  close $report
}
