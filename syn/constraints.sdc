set clock_period 2500
set clock_port [get_ports clk]

# unit outputs are registered where the stage table allows, so a port carries a clock-to-q
# plus wire on the driving side and the same on the receiving side
set input_delay_max 500
set input_delay_min 30
set output_delay_max 500
set output_delay_min -20

create_clock -name clk -period $clock_period $clock_port
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
