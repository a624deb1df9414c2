`verilator_config
// Each waiver names the file, the rule and the reason.
