set clk_period 2353
set clk_port i_clk

set input_delay_max [expr {0.30 * $clk_period}]
set input_delay_min [expr {0.05 * $clk_period}]
set output_delay_max [expr {0.30 * $clk_period}]
set output_delay_min 0

create_clock -name core_clock -period $clk_period [get_ports $clk_port]

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_max -clock core_clock $data_inputs
set_input_delay -min $input_delay_min -clock core_clock $data_inputs
set_output_delay -max $output_delay_max -clock core_clock [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]
