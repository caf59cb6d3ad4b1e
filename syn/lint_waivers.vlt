`verilator_config

// A package serves several modules, and each module uses only part of its parameters and function arguments.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*_pkg.sv"

// The disable iff of every concurrent assertion is taken as a synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'"

// The synchronized reset gates every ready output low during reset and disables the assertions, both synchronous uses.
lint_off -rule SYNCASYNCNET -file "*/bx_reset_sync.sv" -match "*stage_q*"
