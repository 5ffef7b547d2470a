# Routing completeness and slack at every corner of a finished unit

define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach library $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $library
  }
}
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(RESULTS_DIR)/6_final.sdc
source $::env(SET_RC_TCL)
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  extract_parasitics -ext_model_file $::env(RCX_RULES)
}

# Signal nets with two or more pins and no wire
set open_nets 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts "signal nets $signal_nets, without wires $open_nets"

foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts [format "corner %s setup %.1f ps hold %.1f ps" $corner $setup $hold]
}
report_checks -path_delay max -group_path_count 3 -fields {fanout} -digits 1
report_checks -path_delay min -group_path_count 1 -digits 1
