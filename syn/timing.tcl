# Setup timing of the synthesized netlist at the slow corner, run by the flow's own OpenROAD
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The reset net is not buffered before placement, so its fanout delay means nothing yet. Only data
# paths are timed here; layout times the reset too.
set_false_path -from [get_ports -quiet {i_rst_n *_rst_n}]

# Setup is worst at the slow corner, so the worst over both corners is the slow corner's
report_worst_slack -max -digits 0 > $::env(REPORTS_DIR)/synth_timing.txt
report_tns -max -digits 0 >> $::env(REPORTS_DIR)/synth_timing.txt

report_checks -path_delay max -corner WC -group_path_count 200 -endpoint_path_count 1 \
  -format end > $::env(REPORTS_DIR)/synth_timing_ends.txt
report_checks -path_delay max -corner WC -group_path_count 200 -endpoint_path_count 1 \
  -fields {fanout} -digits 0 > $::env(REPORTS_DIR)/synth_timing_paths.txt
