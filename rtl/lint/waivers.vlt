`verilator_config

// Package parameters are read by some builds only
lint_off -rule UNUSEDPARAM -file "*/mvr_pkg.sv"

// Assertions read the asynchronous reset in their disable iff clause
lint_off -rule SYNCASYNCNET
