`verilator_config
// Each waiver names the rule, its scope and the reason.

// The reset reaches flops only as an asynchronous reset. The synchronous use that the rule
// sees is the disable condition of concurrent assertions, which holds no logic.
lint_off -rule SYNCASYNCNET -file "*"

// The package states every constant of the air interface, and some (the preamble length)
// are read only by the testbench and the documents.
lint_off -rule UNUSEDPARAM -file "*qf_pkg.sv"
