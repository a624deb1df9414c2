[tasks]
proof
search
control

[options]
proof: mode prove
proof: depth 2
search: mode bmc
search: depth 40
control: mode bmc
control: depth 40

[engines]
smtbmc bitwuzla

[script]
proof: read_slang @ORIGINAL@/qf_pkg.sv @ORIGINAL@/qf_mon_count.sv @ORIGINAL@/qf_mon_health.sv @ORIGINAL@/qf_mon_passage.sv @ORIGINAL@/qf_mon_timer.sv @ORIGINAL@/qf_safety_monitor.sv @MUTANT@/qf_safety_monitor.sv M32_miter.sv --top M32_miter
search: read_slang -D OUTPUTS_ONLY @ORIGINAL@/qf_pkg.sv @ORIGINAL@/qf_mon_count.sv @ORIGINAL@/qf_mon_health.sv @ORIGINAL@/qf_mon_passage.sv @ORIGINAL@/qf_mon_timer.sv @ORIGINAL@/qf_safety_monitor.sv @MUTANT@/qf_safety_monitor.sv M32_miter.sv --top M32_miter
control: read_slang -D OUTPUTS_ONLY @ORIGINAL@/qf_pkg.sv @ORIGINAL@/qf_mon_count.sv @ORIGINAL@/qf_mon_health.sv @ORIGINAL@/qf_mon_passage.sv @ORIGINAL@/qf_mon_timer.sv @ORIGINAL@/qf_safety_monitor.sv @CONTROL@/qf_safety_monitor.sv M32_miter.sv --top M32_miter
prep -top M32_miter

[files]
@HERE@/M32_miter.sv
