[tasks]
proof
reset
search
control

[options]
proof: mode prove
proof: depth 1
reset: mode bmc
reset: depth 3
search: mode bmc
search: depth 40
control: mode bmc
control: depth 40

[engines]
smtbmc bitwuzla

[script]
proof: read_slang -D HELD_RESET @ORIGINAL@/qf_pkg.sv @ORIGINAL@/qf_cr_cos_table.sv @ORIGINAL@/qf_cr_cordic.sv @ORIGINAL@/qf_cr_loop.sv @ORIGINAL@/qf_cr_lock.sv @ORIGINAL@/qf_cr_slip.sv @ORIGINAL@/qf_carrier_recovery.sv @MUTANT@/qf_carrier_recovery.sv M42_miter.sv --top M42_miter
reset: read_slang -D RESET_STEP @ORIGINAL@/qf_pkg.sv @ORIGINAL@/qf_cr_cos_table.sv @ORIGINAL@/qf_cr_cordic.sv @ORIGINAL@/qf_cr_loop.sv @ORIGINAL@/qf_cr_lock.sv @ORIGINAL@/qf_cr_slip.sv @ORIGINAL@/qf_carrier_recovery.sv @MUTANT@/qf_carrier_recovery.sv M42_miter.sv --top M42_miter
search: read_slang -D OUTPUTS_ONLY @ORIGINAL@/qf_pkg.sv @ORIGINAL@/qf_cr_cos_table.sv @ORIGINAL@/qf_cr_cordic.sv @ORIGINAL@/qf_cr_loop.sv @ORIGINAL@/qf_cr_lock.sv @ORIGINAL@/qf_cr_slip.sv @ORIGINAL@/qf_carrier_recovery.sv @MUTANT@/qf_carrier_recovery.sv M42_miter.sv --top M42_miter
control: read_slang -D OUTPUTS_ONLY @ORIGINAL@/qf_pkg.sv @ORIGINAL@/qf_cr_cos_table.sv @ORIGINAL@/qf_cr_cordic.sv @ORIGINAL@/qf_cr_loop.sv @ORIGINAL@/qf_cr_lock.sv @ORIGINAL@/qf_cr_slip.sv @ORIGINAL@/qf_carrier_recovery.sv @CONTROL@/qf_carrier_recovery.sv M42_miter.sv --top M42_miter
prep -top M42_miter
# Map the cosine tables to logic, because a table left as a memory would start from any contents
# in the induction step
memory_map
opt -fast

[files]
@HERE@/M42_miter.sv
