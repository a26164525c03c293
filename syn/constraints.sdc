set clock_period 2083
set port_max_delay [expr {$clock_period * 0.25}]

# The minimum port delay stands for the neighbouring unit's clock insertion
# delay and clock to output time. A smaller value makes every input path a
# hold violation once the clock tree is built.
set port_min_delay [expr {$clock_period * 0.10}]

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 20 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $port_max_delay -clock clk $data_inputs
set_input_delay -min $port_min_delay -clock clk $data_inputs
set_output_delay -max $port_max_delay -clock clk [all_outputs]
set_output_delay -min $port_min_delay -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
