`verilator_config
// The guardian domain has no logic until the guardian is built; its clock and reset are ports of the final top
lint_off -rule UNUSEDSIGNAL -file "*/stg_ttcc.sv" -match "*bg_*"
// AXI PROT is accepted and ignored, as the interface specification states
lint_off -rule UNUSEDSIGNAL -file "*/stg_host_if.sv" -match "*prot*"
// Package constants are shared by all units, and no single unit uses every one
lint_off -rule UNUSEDPARAM -file "*/stg_pkg.sv"
// The assertion macros disable on the same reset that clears the flops asynchronously, and only simulation reads it
lint_off -rule SYNCASYNCNET
// The host interface takes the POC events and the membership status when its ports for them land
lint_off -rule UNUSEDSIGNAL -file "*/stg_ttcc.sv" -match "*poc_evt*"
lint_off -rule UNUSEDSIGNAL -file "*/stg_ttcc.sv" -match "*mem_status*"
