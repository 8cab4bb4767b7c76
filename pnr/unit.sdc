# PORT BUDGETS
# Maximum input and output delay of each unit in ps: the worst share of the period
# spent outside the unit by the paths across its border in nd_top, as make
# pnr-budget reports it (rounded up to 5 ps). An input budget is the arrival at
# the unit's pin, an output budget the time from its pin to the capturing register
# with its setup. Most late inputs are the load-store E1 hold, which settles 1.7 to
# 2.4 ns into the cycle.
set unit $::env(DESIGN_NAME)
array set input_max {
  nd_debug 2420 nd_axi_slv 2060 nd_axi_mst 625 nd_aslot 2345 nd_vote 2715 nd_dtcm 1695
}
array set output_max {
  nd_debug 2310 nd_axi_slv 1780 nd_axi_mst 665 nd_aslot 2455 nd_vote 2680 nd_dtcm 865
}

# A port is driven by a register of the next unit and read by one, so the minimum
# delays are a fast clock-to-output on the way in and no hold time on the way out.
set input_min 20
set output_min 0

# rst_ni comes from the top-level port and core_rst_ni from a register of the debug
# unit, so both get the fifth of the period that the top gives its ports.
set reset_max 625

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
  # Every port first takes the worst share of its unit. A port bus that a path of
  # nd_top crosses then takes the share of its own worst path (pnr/budgets.tcl).
  set data_inputs [delete_from_list [all_inputs] [concat [get_ports clk_i] $reset_ports]]
  set_input_delay -max $input_max($unit) -clock core_vclk $data_inputs
  set_input_delay -min $input_min -clock core_vclk $data_inputs
  set_output_delay -max $output_max($unit) -clock core_vclk [all_outputs]
  set_output_delay -min $output_min -clock core_vclk [all_outputs]

  source [file join $::env(LAYOUT_DIR) budgets.tcl]
  foreach {name bus way delay} $port_budgets {
    if {$name ne $unit} {
      continue
    }
    set patterns [list $bus "$bus\\\[*\\\]"]
    if {$way eq "in"} {
      set_input_delay -max $delay -clock core_vclk [get_ports -quiet -filter "direction == input" $patterns]
    } else {
      set_output_delay -max $delay -clock core_vclk [get_ports -quiet -filter "direction == output" $patterns]
    }
  }
}
