# Core clock and port budgets for tg_top and each of its units (times in ps)
set clock_period 1875.0
set clock_uncertainty 50.0

# Chip ports (rst_n is one in tg_top, tg_csr and tg_demap)
set input_max 500.0
set input_min 50.0
set output_max 500.0
set output_min 50.0

# A unit output that another unit reads must settle within 600 ps of the clock edge at the unit's
# ports, which is a register behind its unit's clock tree and clock gate, and its wire. The reading
# unit starts the path at 700 ps, so the two budgets add up to the period and the uncertainty with
# 100 ps to spare for the wires and gates of tg_top between the units.
set unit_output_max 1225.0
set unit_input_max 700.0
set top_wires 100.0
set path_max [expr {$clock_period - $clock_uncertainty}]

# A unit is told by a port that only it has
proc has_port {name} {
  expr {[llength [get_ports -quiet $name]] > 0}
}

set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]
set_input_delay -max $unit_input_max -clock clk $data_inputs
# A unit input comes from a register of another unit or of tg_top, which hangs on the same
# balanced clock tree as the unit's own registers, so its earliest change counts that tree's
# latency. We take 250 ps of it, against the 315 to 320 ps that a unit's registers sit behind in
# its own layout. Against an ideal launch clock the 50 ps minimum padded tg_tr's rst_n and
# seq_freewheel and tg_cpr's cfg_mode with up to 35 hold buffers, which then missed setup. The
# chip ports keep the 50 ps.
set sender_tree 250.0
set_input_delay -min [expr {$input_min + $sender_tree}] -clock clk $data_inputs
set chip_inputs [get_ports -quiet {csr_rst_n s_adc_* s_apb_psel s_apb_penable s_apb_pwrite
  s_apb_paddr* s_apb_pwdata* s_apb_pstrb* s_apb_pprot* m_axis_tready}]
if {[has_port s_apb_psel] || [has_port m_axis_tready]} {
  lappend chip_inputs {*}[get_ports rst_n]
}
if {[llength $chip_inputs] > 0} {
  set_input_delay -max $input_max -clock clk $chip_inputs
  set_input_delay -min $input_min -clock clk $chip_inputs
}

# Every port is taken as a unit port first, and the chip ports get their own budget after
set_output_delay -max $unit_output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
set chip_outputs [get_ports -quiet {m_axis_tvalid m_axis_tdata* m_axis_tkeep* m_axis_tlast m_axis_tuser
  s_apb_prdata* s_apb_pready s_apb_pslverr irq}]
if {[llength $chip_outputs] > 0} {
  set_output_delay -max $output_max -clock clk $chip_outputs
}

# Paths that cross a unit without a register share the period along the way. Each unit on such a
# path gets its own part, and the next one starts where that part and the wires of tg_top end.
proc ports_among {patterns ports} {
  set found {}
  foreach port [get_ports -quiet $patterns] {
    if {[lsearch -exact $ports $port] >= 0} {
      lappend found $port
    }
  }
  return $found
}

proc pass_through {outputs inputs start share} {
  global path_max top_wires
  set out_ports [ports_among $outputs [all_outputs]]
  if {[llength $out_ports] > 0} {
    set_output_delay -max [expr {$path_max - $start - $share}] -clock clk $out_ports
  }
  set in_ports [ports_among $inputs [all_inputs]]
  if {[llength $in_ports] > 0} {
    set_input_delay -max [expr {$start + $share + $top_wires}] -clock clk $in_ports
  }
}

# tg_foe gates its lock for tg_csr and its suspect flag for tg_cpr with seq_fine_en. tg_seq takes
# the lock ungated from its register and gates the output with the lock inputs of the same cycle
# on their way to tg_demap.
set fine_share 150.0
if {[has_port seq_fine_en]} {
  pass_through {fine_lock out_suspect} {} $unit_input_max $fine_share
}
if {[has_port cfg_cpr_window]} {
  pass_through {} {in_suspect} $unit_input_max $fine_share
}
pass_through {} {foe_fine_lock} $unit_input_max $fine_share
pass_through {out_enable lock_down} {out_enable lock_down} $unit_input_max 170.0

# tg_csr decodes the coefficient write from the APB inputs and gates it with tg_cdc's own
# swap_pending, the latest input on the way. The address and data pass tg_csr as wires from paddr
# and pwdata, which the unit budgets already allow 100 ps.
pass_through {cdc_coef_wr_en} {coef_wr_en} $unit_input_max 150.0
