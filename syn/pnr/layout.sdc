# Layout constraints: the block SDC, then the unit's registered inputs.
source $::env(LBF_ROOT)/syn/lbf.sdc
source $::env(LBF_ROOT)/syn/unit_ports.sdc
