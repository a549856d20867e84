# Input delays of the unit runs at ports that the neighbouring unit drives straight from a
# register, read after lbf.sdc. The 30% budget of lbf.sdc stands for logic in front of a
# port, and a registered port has none. The delay given here is the clock-to-output time
# of the driving flop at the slow corner (about 0.35 ns for sg13g2_dfrbpq_1 at light load)
# with margin for the wire between the units.
set registered_input_delay 1.0

proc registered_inputs {patterns} {
  set ports [get_ports $patterns]
  if {[llength $ports] == 0} {
    error "unit_ports.sdc: no port matches $patterns"
  }
  set_input_delay -max $::registered_input_delay -clock core_clock {*}$::port_reference $ports
}

switch -- $::env(LBF_TOP) {
  lbf_chbuf {
    # dg_fill_o, dg_valid_o, dg_tag_o and dg_base_o of lbf_delaygen are its registers
    # fill_q, valid_q, tag_q and base_q.
    registered_inputs {dg_fill_i dg_valid_i dg_tag_i* dg_base_i*}
    # The time base tb_o of lbf_ingest is its registers tick_q and period_q.
    registered_inputs {tb_i*}
    # tick_next_o of lbf_ingest is its registers tick_q and locked_q through one XOR gate,
    # which the margin of the delay covers.
    registered_inputs {tick_next_i}
  }
}
