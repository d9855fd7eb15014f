`verilator_config

// disable iff in the assertion macros samples the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"
