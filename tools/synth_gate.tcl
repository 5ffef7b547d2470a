# Flat synthesis of tg_top for simulation of the netlist
lassign $argv top ns out_dir threads sdc file_list
set libraries [lrange $argv 6 end]
source [file join [file dirname [info script]] synth_common.tcl]
read_libraries $libraries $threads

set options [list -top $top -parameter NS=$ns]
set sources {}
read_file_list $file_list options sources
read_rtl {*}$options {*}$sources
read_sdc $sdc

synthesize
write_netlist -flat $out_dir/$top.v

report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt

# Paths between units. The netlist is flat, so a register or clock gate belongs to the unit whose
# instance name begins its own, and those of tg_top itself form a group of their own. For every
# group we report the worst endpoints in it (registers and clock-gate enables) that start at a
# register of another group.
proc unit_of {cell} {
  set name [get_full_name $cell]
  set dot [string first . $name]
  return [expr {$dot < 0 ? "tg_top" : [string range $name 0 [expr {$dot - 1}]]}]
}
set starts {}
set ends {}
foreach register [all_registers -cells] {
  dict lappend starts [unit_of $register] $register
  dict lappend ends [unit_of $register] $register
}
foreach gate [get_cells -filter {ref_name =~ ICG*} *] {
  dict lappend ends [unit_of $gate] $gate
}

file mkdir $out_dir/between_units
dict for {group endpoints} $ends {
  set others {}
  dict for {other registers} $starts {
    if {$other ne $group} {
      lappend others {*}$registers
    }
  }
  report_checks -from $others -to $endpoints -path_count 5 -format end > $out_dir/between_units/$group.txt
  report_checks -from $others -to $endpoints > $out_dir/between_units/$group.path.txt
}
