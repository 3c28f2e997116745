set clock_port   clk_i
set clock_period 2778
set io_max       [expr {0.3 * $clock_period}]
set io_min       50

create_clock -name clk -period $clock_period [get_ports $clock_port]

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max $io_max $data_inputs
set_input_delay  -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]
