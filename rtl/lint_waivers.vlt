`verilator_config

// disable iff (!rst_ni) in the assertion macros counts as a synchronous use of
// the asynchronous reset, so every module with assertions would trip it
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"
