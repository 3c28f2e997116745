set clock_port   clk_i
set clock_period 2778
set io_max       [expr {0.3 * $clock_period}]
# an input is launched by a register of the neighbouring block, 34 ps or
# more after the clock at the fast corner (the smallest ASAP7 register at
# light load), and an output path into such a register is taken to exceed
# its hold time by as much, both rounded down to 30 ps
set io_min       30

create_clock -name clk -period $clock_period [get_ports $clock_port]

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max $io_max $data_inputs
set_input_delay  -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]
