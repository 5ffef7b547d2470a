# Unit synthesis at the slow corner, with stages and a reference for the equivalence check
lassign $argv top ns out_dir threads sdc file_list
set libraries [lrange $argv 6 end]
source [file join [file dirname [info script]] synth_common.tcl]
read_libraries $libraries $threads

# File list as the simulators take it
set options [list -top $top]
if {$ns ne ""} {
  lappend options -parameter NS=$ns
}
set sources {}
read_file_list $file_list options sources

# Every register kept under its source name, so that the equivalence check finds each by name. A
# large unit needs this: matching merged registers by search ran out of memory on tg_cdc.
if {[info exists ::env(SYNTH_KEEP_REGISTERS)] && $::env(SYNTH_KEEP_REGISTERS) eq "1"} {
  set_register_policy keep
  set_keep_registers
}
read_rtl {*}$options {*}$sources
read_sdc $sdc

synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

# The reference comes from the same read of the sources, so that an edit to the RTL during
# layout cannot show up as a difference
write_reference -findings $out_dir/ref.found $out_dir/ref.v

report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 5 > $out_dir/checks.txt

# Slack of every output, so that a unit output that misses its budget is seen by name
report_checks -to [all_outputs] -path_count 100000 -format end > $out_dir/outputs.txt
report_checks -from [all_inputs] -path_count 100000 -format end > $out_dir/inputs.txt
