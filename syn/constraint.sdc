# One 360 MHz clock. Every port is registered inside its unit, so 40 % of the period is left
# outside the block for the maximum delays, and 20 ps for the minimum (hold) delays.
set clk_period 2778
set io_max [expr {$clk_period * 0.4}]
set io_min 20

create_clock -name core_clock -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# Port delays count from the clock's arrival at one of our own flip-flops (the first by name), not
# from the ideal edge. The flip-flops that drive and read a unit's ports sit in other units on the
# same balanced clock tree, so their clock comes as late as ours at every corner. Before clock tree
# synthesis the clock is ideal and this changes nothing.
set port_options {}
set clock_sinks [all_registers -edge_triggered -clock_pins]
if { [llength $clock_sinks] > 0 } {
  set names {}
  foreach pin $clock_sinks {
    lappend names [get_full_name $pin]
  }
  set port_options [list -reference_pin [get_pins [lindex [lsort $names] 0]]]
}

set inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock core_clock {*}$port_options $inputs
set_input_delay -min $io_min -clock core_clock {*}$port_options $inputs
set_output_delay -max $io_max -clock core_clock {*}$port_options [all_outputs]
set_output_delay -min $io_min -clock core_clock {*}$port_options [all_outputs]
