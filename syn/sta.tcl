# OpenSTA setup and hold check of one synthesized build, slow corner.
set top $::env(LBF_TOP)
set out $::env(LBF_OUT)
set ref $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

read_liberty $ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [lsort [glob $ref/sg13g2_sram/lib/*_slow_1p08V_125C.lib]] {
  read_liberty $lib
}
read_verilog $out/netlist_buffered.v
link_design $top
read_sdc syn/lbf.sdc

# Time data pins only. The reset tree is built by the layout flow, and before it the
# unbuffered reset net would dominate every recovery check.
set sta_recovery_removal_checks_enabled 0

# PATH GROUPS
# Paths between flops are reported apart from paths that start or end at a port, whose
# budget comes from the port delays of the SDC.
set flops [all_registers]
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
group_path -name in2out -from $inputs -to [all_outputs]
group_path -name in2reg -from $inputs -to $flops
group_path -name reg2out -from $flops -to [all_outputs]
group_path -name reg2reg -from $flops -to $flops

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -fields {slew cap fanout} -digits 3 > $out/setup_paths.txt
report_checks -path_delay min -group_path_count 5 -digits 3 > $out/hold_paths.txt
set fh [open $out/timing.txt w]
puts $fh "setup_wns [format %.3f [worst_slack -max]]"
puts $fh "setup_tns [format %.3f [total_negative_slack -max]]"
puts $fh "hold_wns [format %.3f [worst_slack -min]]"
foreach group {reg2reg in2reg reg2out in2out} {
  set ends [find_timing_paths -path_group $group -path_delay max -group_path_count 1]
  if {[llength $ends] == 0} {
    puts $fh "setup_wns_$group none"
  } else {
    puts $fh "setup_wns_$group [format %.3f [get_property [lindex $ends 0] slack]]"
  }
}
close $fh

# FAILING ENDPOINTS
set fh [open $out/violations.txt w]
foreach path_end [find_timing_paths -path_delay max -slack_max 0 -group_path_count 100000 -endpoint_path_count 1] {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  puts $fh "[format %.3f [get_property $path_end slack]] $start $end"
}
close $fh
exit
