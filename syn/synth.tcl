# Yosys synthesis of one build to SG13G2 standard cells and SRAM macros, slow corner.
yosys -import

set top $::env(LBF_TOP)
set channels $::env(LBF_CHANNELS)
set out $::env(LBF_OUT)
set period_ps $::env(LBF_PERIOD_PS)
set ref $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set cell_lib $ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set macro_libs [lsort [glob $ref/sg13g2_sram/lib/*_slow_1p08V_125C.lib]]
set dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

# ELABORATE
foreach lib [concat [list $cell_lib] $macro_libs] {
  read_liberty -lib $lib
}
read_slang --keep-hierarchy -D LBF_SG13G2_MACROS -f rtl/lbf.f --top $top -G NUM_CHANNELS=$channels
hierarchy -check -top $top
write_rtlil $out/elab.il

# MERGE REPLICATED UNITS
exec python3 syn/dedup.py $out/elab.il $out/dedup.il >@ stdout
design -reset
foreach lib [concat [list $cell_lib] $macro_libs] {
  read_liberty -lib $lib
}
read_rtlil $out/dedup.il
file delete $out/elab.il
hierarchy -check -top $top

# GENERIC SYNTHESIS
synth -top $top -noabc
opt_clean -purge

# TECHNOLOGY MAPPING
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
dfflibmap -liberty $cell_lib {*}$dont_use_args
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell sg13g2_buf_4"
puts $constr "set_load 6.0"
close $constr
abc -liberty $cell_lib -D $period_ps -constr $out/abc.constr {*}$dont_use_args
opt_clean -purge
setundef -zero
hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
opt_clean -purge
check -assert -noinit

# RESULTS
set stat_libs [list -liberty $cell_lib]
foreach lib $macro_libs {
  lappend stat_libs -liberty $lib
}
tee -q -o $out/stat.json stat -json -top $top {*}$stat_libs
tee -q -o $out/stat.txt stat -top $top {*}$stat_libs
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
