# Setup and hold at both corners, of the synthesized netlist or (MLY_TIMING=layout) the routed design
source $::env(SCRIPTS_DIR)/load.tcl

if { [env_var_equals MLY_TIMING layout] } {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set stage 6_signoff
} else {
  load_design 1_synth.odb 1_synth.sdc

  # The reset net is not buffered before placement, so its fanout delay means nothing yet. Only
  # data paths are timed here. Layout times the reset too.
  set_false_path -from [get_ports -quiet {i_rst_n *_rst_n}]
  set stage synth
}

proc ps { value } {
  if { abs($value) > 1e20 } {
    return none
  }
  return [format %.0f $value]
}

# Worst slack and negative sum per check and corner
set report [open $::env(REPORTS_DIR)/${stage}_timing.txt w]
foreach check {setup hold} min_max {-max -min} {
  foreach corner $::env(CORNERS) {
    set worst [sta::worst_slack -scene $corner $min_max]
    set tns [sta::total_negative_slack -scene $corner $min_max]
    puts $report "$check $corner slack [ps $worst] tns [ps $tns]"
  }
}

# Register to register alone, because a unit synthesized by itself sees its neighbours as ports
if { $stage == "synth" } {
  set paths {}
  if { [llength [all_registers]] > 0 } {
    set paths [find_timing_paths -from [all_registers -clock_pins] \
      -to [all_registers -data_pins] -path_delay max -group_path_count 1]
  }
  if { [llength $paths] > 0 } {
    puts $report "reg-to-reg slack [ps [sta::time_sta_ui [[lindex $paths 0] slack]]]"
  } else {
    puts $report "reg-to-reg slack none"
  }
} else {
  puts $report "routed [design_is_routed]"
}
close $report

# Worst paths
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 200 -endpoint_path_count 1 \
    -format end > $::env(REPORTS_DIR)/${stage}_timing_ends_$corner.txt
  report_checks -path_delay min_max -scenes $corner -fields {fanout} -digits 0 \
    > $::env(REPORTS_DIR)/${stage}_timing_paths_$corner.txt
}
