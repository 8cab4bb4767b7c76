# CLOCK
# The lane has no flop, so its paths are timed against a virtual clock.
set clock_period 3125
create_clock -name core_clk -period $clock_period
set_clock_uncertainty 60 [get_clocks core_clk]

# PORT DELAYS
# The operands reach E1 through the register bypass, which is given a third of the
# period. The product goes straight into the slot's E2 register.
set_input_delay -max 1000 -clock core_clk [all_inputs]
set_input_delay -min 50 -clock core_clk [all_inputs]
set_output_delay -max 100 -clock core_clk [all_outputs]
set_output_delay -min 0 -clock core_clk [all_outputs]
