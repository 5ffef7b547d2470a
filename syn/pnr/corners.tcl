# Routing completeness, router violations and slack at every corner of a finished unit. Every
# figure is printed, and the script then exits with an error if any of them fails or is missing.

set failures {}

proc fail {message} {
  global failures
  lappend failures $message
}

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
if {$signal_nets == 0} {
  fail "no signal net found"
}
if {$open_nets > 0} {
  fail "$open_nets open nets"
}

# The router writes one entry per violation and leaves the file empty when there is none. A file
# with text but no entry is a format we cannot read, and fails.
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_report]} {
  fail "no router violation report $drc_report"
} else {
  set channel [open $drc_report]
  set text [read $channel]
  close $channel
  set violations [regexp -all -line {^\s*violation type} $text]
  puts "router violations $violations"
  if {$violations > 0} {
    fail "$violations router violations"
  } elseif {[string trim $text] ne ""} {
    fail "router violation report not understood"
  }
}

# Worst slack of each corner. A corner without a timed path returns an infinite slack, which
# is no result.
foreach corner $::env(CORNERS) {
  set figures {}
  foreach check {setup hold} {
    set slack [worst_slack -[expr {$check eq "setup" ? "max" : "min"}] -corner $corner]
    if {![string is double -strict $slack] || abs($slack) > 1e6} {
      fail "no $check slack at corner $corner ($slack)"
      lappend figures "$check none"
    } else {
      if {$slack < 0} {
        fail "$check slack [format %.1f $slack] ps at corner $corner"
      }
      lappend figures [format "%s %.1f ps" $check $slack]
    }
  }
  puts "corner $corner [join $figures { }]"
}
report_checks -path_delay max -group_path_count 3 -fields {fanout} -digits 1
report_checks -path_delay min -group_path_count 1 -digits 1

if {[llength $failures] > 0} {
  foreach message $failures {
    puts "layout check failed: $message"
  }
  exit 1
}
puts "layout check passed"
