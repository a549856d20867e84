# Timing repair after the clock tree, with room for the hold buffers.

# PORT BUDGETS ON THE TREE
# The SDC port budgets are written against the ideal clock, while a routed register sees
# the clock about 1.5 ns later. Re-read the SDC with the budgets referenced to the clock pin
# of the register with the median insertion delay, as a neighbouring unit would launch and
# capture them. Otherwise every flop fed from a port needs the whole insertion delay in
# hold buffers, and those buffers sit on the port's setup paths. SDC_FILE is not set in
# this stage, so the SDC is found from LBF_ROOT.
set clock_pins {}
foreach pin [all_registers -clock_pins] {
  lappend clock_pins [list [get_full_name $pin] [get_property $pin arrival_max_rise]]
}
set clock_pins [lsort -real -index 1 $clock_pins]
lassign [lindex $clock_pins [expr { [llength $clock_pins] / 2 }]] ::lbf_port_clock_pin latency
puts "Port budgets referenced to $::lbf_port_clock_pin, [format %.3f $latency] ns"
read_sdc $::env(LBF_ROOT)/syn/pnr/layout.sdc
set_propagated_clock [all_clocks]

# MACRO HOLD MARGIN
# At the SRAM data and address pins the routed design had up to 0.41 ns less hold slack
# than the placement estimate seen here (framer, slow corner), where flop inputs lost
# little. The repair therefore aims LBF_MACRO_HOLD_MARGIN higher at the macros, through
# a larger hold uncertainty on their clock pins that is removed again after the repair.
set macro_clock_pins {}
foreach inst [[ord::get_db_block] getInsts] {
  if { [[$inst getMaster] isBlock] } {
    foreach pin [get_pins -of_objects [get_cells [$inst getName]]] {
      if { [string match *_CLK [get_property $pin lib_pin_name]] } {
        lappend macro_clock_pins $pin
      }
    }
  }
}
puts "Hold margin raised by $::env(LBF_MACRO_HOLD_MARGIN) ns at [llength $macro_clock_pins] macro clock pins"
if { [llength $macro_clock_pins] > 0 } {
  set_clock_uncertainty -hold [expr { $::clk_hold_uncertainty + $::env(LBF_MACRO_HOLD_MARGIN) }] \
    $macro_clock_pins
}

# REPAIR
# The flow's own repair stops at 20% new buffers, short of the hold buffers that the SRAM
# data inputs need at the fast corner, so it is skipped (SKIP_CTS_REPAIR_TIMING) and run
# here with a 50% limit.
repair_timing -setup_margin 0 -hold_margin $::env(HOLD_SLACK_MARGIN) -repair_tns 100 \
  -max_buffer_percent 50 -match_cell_footprint -verbose
if { [llength $macro_clock_pins] > 0 } {
  unset_clock_uncertainty -hold $macro_clock_pins
}
detailed_placement
check_placement -verbose
