# Unit synthesis at the slow corner, with stages and a reference for the equivalence check
lassign $argv top ns out_dir threads sdc file_list
set libraries [lrange $argv 6 end]

foreach library $libraries {
  read_liberty $library
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7*}
set_design_rules -same_polarity
set_thread_count $threads

# File list as the simulators take it
set options [list -top $top]
if {$ns ne ""} {
  lappend options -parameter NS=$ns
}
set sources {}
set channel [open $file_list]
set words [regexp -all -inline {\S+} [read $channel]]
close $channel
for {set i 0} {$i < [llength $words]} {incr i} {
  set word [lindex $words $i]
  if {[string match +incdir+* $word]} {
    foreach dir [lrange [split $word +] 2 end] {
      if {$dir ne ""} { lappend options -include $dir }
    }
  } elseif {[string match +libext+* $word]} {
  } elseif {$word eq "-y"} {
    incr i
    lappend options -library_dir [lindex $words $i]
  } else {
    lappend sources $word
  }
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
