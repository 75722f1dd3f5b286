`verilator_config
// AXI PROT is accepted and ignored, as the interface specification states
lint_off -rule UNUSEDSIGNAL -file "*/stg_host_if.sv" -match "*prot*"
// Package constants are shared by all units, and no single unit uses every one
lint_off -rule UNUSEDPARAM -file "*/stg_pkg.sv"
// The assertion macros disable on the same reset that clears the flops asynchronously, and only simulation reads it
lint_off -rule SYNCASYNCNET
