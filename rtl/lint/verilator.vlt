`verilator_config
// The synchronizer output is the asynchronous reset of the whole block, by design.
lint_off -rule SYNCASYNCNET -file "*/lbf_reset_sync.sv"
// Assertions disable on the asynchronous reset, which Verilator reports as a synchronous use.
lint_off -rule SYNCASYNCNET
