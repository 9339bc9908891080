set clk_name core_clock
set clk_port_name i_clk
set clk_period 3000

# board-level budget for every port, in picoseconds
set input_delay_max 900
set input_delay_min 100
set output_delay_max 900
set output_delay_min -50

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

set data_inputs [delete_from_list [all_inputs] [get_ports $clk_port_name]]

set_input_delay -max $input_delay_max -clock $clk_name $data_inputs
set_input_delay -min $input_delay_min -clock $clk_name $data_inputs
set_output_delay -max $output_delay_max -clock $clk_name [all_outputs]
set_output_delay -min $output_delay_min -clock $clk_name [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
