`verilator_config

// disable iff (!rst_ni) in the assertion macros counts as a synchronous use of
// the asynchronous reset, so every module with assertions would trip it
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

// units read only the fields they need of the shared packed types (job context,
// addresses, line requests); a signal that is not used at all is still reported
lint_off -rule UNUSEDSIGNAL -file "*" -match "*Bits of * not used*"

// the package also holds constants that only software, the specification and
// the testbench use
lint_off -rule UNUSEDPARAM -file "*abx_pkg.sv"

// the synchronizer's last stage is the block's asynchronous reset and also
// feeds the assertion macros' disable condition
lint_off -rule SYNCASYNCNET -file "*abx_rst_sync.sv"
