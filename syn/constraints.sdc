# Core clock and port budgets for tg_top (times in ps)
set clock_period 1875.0
set input_max 500.0
set input_min 50.0
set output_max 500.0
set output_min 50.0

set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port
set_clock_uncertainty 50.0 [get_clocks clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
