# Elaboration checks: no latch, no combinational loop, no undriven or multiply driven net.
yosys hierarchy -check -top lbf_top
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert -noinit
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys scc -select
yosys select -assert-none %
