`verilator_config
// Each waiver names the rule, its scope and the reason.

// The reset reaches flops only as an asynchronous reset. The synchronous use that the rule
// sees is the disable condition of concurrent assertions, which holds no logic.
lint_off -rule SYNCASYNCNET -file "*"

// The package states every constant of the air interface, and some (the preamble length)
// are read only by the testbench and the documents.
lint_off -rule UNUSEDPARAM -file "*qf_pkg.sv"

// Symbol timing takes the whole channel configuration, and the channel gain in it acts in the
// front end.
lint_off -rule UNUSEDSIGNAL -file "*qf_symbol_timing.sv" -match "*'chan_cfg_i'*"

// The strobe reads only the move and watch fields of the timing configuration.
lint_off -rule UNUSEDSIGNAL -file "*qf_st_strobe.sv" -match "*'cfg_i'*"

// The framer takes the whole combining configuration, and its step threshold acts in the combiner.
lint_off -rule UNUSEDSIGNAL -file "*qf_framer.sv" -match "*'comb_cfg_i'*"
