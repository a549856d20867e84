# Lawndale-BF timing constraints, 64 MHz on clk_i.
set clk_name core_clock
set clk_port_name clk_i
set clk_period 15.625

# Input and output budgets in ns. The max values leave 70% of the period to the core, the
# min values are the hold budget left to the neighbouring logic.
set input_delay_max [expr {$clk_period * 0.3}]
set input_delay_min 0.2
set output_delay_max [expr {$clk_period * 0.3}]
set output_delay_min 0.2

# CLOCK
create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]
set_clock_uncertainty -setup 0.25 [get_clocks $clk_name]
set_clock_uncertainty -hold 0.1 [get_clocks $clk_name]
set_clock_transition 0.15 [get_clocks $clk_name]

# PORTS
set clk_port [get_ports $clk_port_name]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set_input_delay -max $input_delay_max -clock $clk_name $data_inputs
set_input_delay -min $input_delay_min -clock $clk_name $data_inputs
set_output_delay -max $output_delay_max -clock $clk_name [all_outputs]
set_output_delay -min $output_delay_min -clock $clk_name [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.01 [all_outputs]
