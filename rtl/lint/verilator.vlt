`verilator_config

// disable iff in the assertion macros samples the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

// the synchronized reset drives asynchronous resets and is sampled by disable iff
lint_off -rule SYNCASYNCNET -file "*hal_rst_sync.sv" -match "*sync_q*"

// the package holds the register map and codes for software and testbenches too
lint_off -rule UNUSEDPARAM -file "*hal_pkg.sv"
