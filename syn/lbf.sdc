# Lawndale-BF timing constraints, 64 MHz on clk_i.
set clk_name core_clock
set clk_port_name clk_i
set clk_period 15.625
set clk_hold_uncertainty 0.1

# Input and output budgets in ns. The max values leave 70% of the period to the core, the
# min values are the hold budget left to the neighbouring logic.
set input_delay_max [expr {$clk_period * 0.3}]
set input_delay_min 0.2
set output_delay_max [expr {$clk_period * 0.3}]
set output_delay_min 0.2

# CLOCK
create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]
set_clock_uncertainty -setup 0.25 [get_clocks $clk_name]
set_clock_uncertainty -hold $clk_hold_uncertainty [get_clocks $clk_name]
set_clock_transition 0.15 [get_clocks $clk_name]

# PORTS
set clk_port [get_ports $clk_port_name]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
# A layout run names a register clock pin in lbf_port_clock_pin once its clock tree is
# built. The budgets then start and end on a leaf of that tree, as they do in the
# neighbouring units, instead of at the clock port.
set port_reference {}
if {[info exists ::lbf_port_clock_pin]} {
  set port_reference [list -reference_pin [get_pins $::lbf_port_clock_pin]]
}
set_input_delay -max $input_delay_max -clock $clk_name {*}$port_reference $data_inputs
set_input_delay -min $input_delay_min -clock $clk_name {*}$port_reference $data_inputs
set_output_delay -max $output_delay_max -clock $clk_name {*}$port_reference [all_outputs]
set_output_delay -min $output_delay_min -clock $clk_name {*}$port_reference [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.01 [all_outputs]
