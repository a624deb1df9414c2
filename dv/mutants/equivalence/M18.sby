[tasks]
proof
search
control

[options]
proof: mode prove
proof: depth 2
search: mode bmc
search: depth 30
control: mode bmc
control: depth 30

[engines]
smtbmc bitwuzla

[script]
proof: read_slang @ORIGINAL@/qf_pkg.sv @ORIGINAL@/qf_fe_fir_coef.sv @ORIGINAL@/qf_fe_fir.sv @MUTANT@/qf_fe_fir.sv M18_miter.sv --top M18_miter
search: read_slang -D OUTPUTS_ONLY @ORIGINAL@/qf_pkg.sv @ORIGINAL@/qf_fe_fir_coef.sv @ORIGINAL@/qf_fe_fir.sv @MUTANT@/qf_fe_fir.sv M18_miter.sv --top M18_miter
control: read_slang -D OUTPUTS_ONLY @ORIGINAL@/qf_pkg.sv @ORIGINAL@/qf_fe_fir_coef.sv @ORIGINAL@/qf_fe_fir.sv @CONTROL@/qf_fe_fir.sv M18_miter.sv --top M18_miter
prep -top M18_miter
# Map the coefficient table to logic, since a table left as a memory is free in the induction step
memory_map -rom-only

[files]
@HERE@/M18_miter.sv
