# CLOCK
set clock_period 3125
create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 60 [get_clocks core_clk]

# PORT DELAYS
# AXI, APB, control and reset ports meet registers on the other side, so they get a
# fifth of the period outside the core.
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max 625 -clock core_clk $inputs
set_input_delay -min 50 -clock core_clk $inputs
set_output_delay -max 625 -clock core_clk [all_outputs]
set_output_delay -min 0 -clock core_clk [all_outputs]
