# PORT BUDGETS
# Maximum delays come from the time of each port in the synthesized nd_top (make
# pnr-budget). An input takes the arrival at the unit's pin, and an output the time
# from its pin to the capturing register with its setup, each rounded up to 5 ps.
# A path that crosses the unit from port to port then keeps the time that the unit
# spends on it in nd_top, and is not charged the worst share of both ports.
set unit $::env(DESIGN_NAME)
source [file join $::env(LAYOUT_DIR) budgets.tcl]

# A port is driven by a register of the next unit and read by one, so the minimum
# delays are the fastest clock-to-output of the kit's flops at BC (32 ps at the least
# slew and load) on the way in, and no hold time on the way out.
set input_min 30
set output_min 0

# rst_ni comes from the top-level port, which has 625 ps outside nd_top, and core_rst_ni
# from the gate of rst_ni and the soft reset. Both reach the unit pins through the buffers
# of the top, which get 500 ps. make pnr-budget gave the latest reset at a unit pin
# 412 to 490 ps after the port in three builds (in the commit unit), so the share is
# rounded up to leave room for the move between builds.
set reset_max [expr {625 + 500}]

set reset_ports [get_ports -quiet {rst_ni core_rst_ni}]

# RESETS
# Read again with LAYOUT_RESET_TREE set once placement has buffered the resets.
if {[info exists ::env(LAYOUT_RESET_TREE)]} {
  set_input_delay -max $reset_max -clock core_vclk $reset_ports
  set_input_delay -min $input_min -clock core_vclk $reset_ports
} else {
  # CLOCK
  set clock_period 3125
  create_clock -name core_clk -period $clock_period [get_ports clk_i]

  # The registers on the other side of each port sit behind a clock tree like this
  # one, so port delays count from a virtual clock that the layout aligns with it.
  create_clock -name core_vclk -period $clock_period

  # Jitter does not move a hold check, which launches and captures on one edge, so
  # hold keeps only a margin for skew between units.
  set_clock_uncertainty -setup 60 [get_clocks {core_clk core_vclk}]
  set_clock_uncertainty -hold 20 [get_clocks {core_clk core_vclk}]

  # DATA PORTS
  set data_inputs [delete_from_list [all_inputs] [concat [get_ports clk_i] $reset_ports]]
  set_input_delay -min $input_min -clock core_vclk $data_inputs
  set_output_delay -min $output_min -clock core_vclk [all_outputs]

  # A unit laid out at a reduced size (nd_operands) has input buses narrower than in
  # nd_top, whose bits no longer sit at the same index. Every bit of such a bus
  # (LAYOUT_NARROWED) takes the latest figure of the bus, as an input taken off does.
  set narrowed {}
  if {[info exists ::env(LAYOUT_NARROWED)]} {
    set narrowed $::env(LAYOUT_NARROWED)
  }

  # An input that nd_top drives from the same flops as another input of the unit
  # (LAYOUT_TWINS, pairs input=twin) is taken off by synthesis, and takes the
  # latest figure of its twin's bus in place of the unit's worst input share.
  set twins {}
  if {[info exists ::env(LAYOUT_TWINS)]} {
    foreach pair $::env(LAYOUT_TWINS) {
      lassign [split $pair =] input twin
      dict set twins $input $twin
    }
  }

  set named {}
  set bus_latest {}
  foreach {name port way delay bits} $port_budgets {
    if {$name ne $unit} {
      continue
    }
    if {![dict exists $bus_latest $port,$way] || [dict get $bus_latest $port,$way] < $delay} {
      dict set bus_latest $port,$way $delay
    }
    if {$port in $narrowed} {
      if {$way ne "in"} {
        error "unit.sdc: $port is narrowed but is not an input"
      }
      continue
    }
    if {[llength $bits] == 0} {
      set patterns [list $port "$port\\\[*\\\]"]
    } else {
      set patterns {}
      foreach range $bits {
        lassign [split $range -] low high
        if {$high eq ""} {
          set high $low
        }
        for {set index $low} {$index <= $high} {incr index} {
          lappend patterns "$port\\\[$index\\\]"
        }
      }
    }
    set direction [expr {$way eq "in" ? "input" : "output"}]
    set ports [get_ports -quiet -filter "direction == $direction" $patterns]
    if {$way eq "in"} {
      set_input_delay -max $delay -clock core_vclk $ports
    } else {
      set_output_delay -max $delay -clock core_vclk $ports
    }
    foreach object $ports {
      dict set named [get_full_name $object] 1
    }
  }

  # Synthesis of nd_top takes off a unit the ports that nothing reads, that are
  # constant or that equal another port, so such a port has no figure of its own. An
  # output taken off is read by nothing in nd_top, or equals an output that keeps its
  # figure and its loads, so it takes 0 ps. An input taken off may equal another input
  # whose arrival cannot be told, so it takes the latest figure of its bus, or the
  # worst input share of its unit if no bit of the bus has one.
  set worst_in [lindex [dict get $unit_worst $unit] 0]
  foreach object $data_inputs {
    set name [get_full_name $object]
    if {![dict exists $named $name]} {
      set bus [regsub {\[\d+\]$} $name ""]
      if {[dict exists $twins $bus] && [dict exists $bus_latest [dict get $twins $bus],in]} {
        set bus [dict get $twins $bus]
      }
      set delay [expr {[dict exists $bus_latest $bus,in] ? [dict get $bus_latest $bus,in] : $worst_in}]
      set_input_delay -max $delay -clock core_vclk $object
    }
  }
  foreach object [all_outputs] {
    if {![dict exists $named [get_full_name $object]]} {
      set_output_delay -max 0 -clock core_vclk $object
    }
  }
}
