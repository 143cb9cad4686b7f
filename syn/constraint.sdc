# One 360 MHz clock. Every port is registered inside its unit, so 40 % of the period is left
# outside the block for the maximum delays, and 20 ps for the minimum (hold) delays.
set clk_period 2778
set io_max [expr {$clk_period * 0.4}]
set io_min 20

create_clock -name core_clock -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

set inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock core_clock $inputs
set_input_delay -min $io_min -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]
