# CLOCK
set clock_period 3125
create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 60 [get_clocks core_clk]

# PORT DELAYS
# The unit sits between core pipeline registers, so a third of the period is left on each
# side. Both resets are left untimed until the reset tree is built in placement.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni core_rst_ni}]]
set_input_delay -max 1000 -clock core_clk $data_inputs
set_input_delay -min 50 -clock core_clk $data_inputs
set_output_delay -max 1000 -clock core_clk [all_outputs]
set_output_delay -min 0 -clock core_clk [all_outputs]
