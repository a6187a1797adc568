`verilator_config

// Package parameters are read by some builds only
lint_off -rule UNUSEDPARAM -file "*/mvr_pkg.sv"

// Assertions read the asynchronous reset in their disable iff clause
lint_off -rule SYNCASYNCNET

// The client request and response arrays of the shared manager are tracked as whole
// signals, which shows a false loop through the arbiter; the elaboration check finds none
lint_off -rule UNOPTFLAT -file "*/mvr_axi_shared.sv"
lint_off -rule UNOPTFLAT -file "*/mvr_rr_arb.sv"
