[tasks]
proof
search
control

[options]
proof: mode prove
proof: depth 2
search: mode bmc
search: depth 50
control: mode bmc
control: depth 30

[engines]
smtbmc bitwuzla

[script]
proof: read_slang @ORIGINAL@/qf_pkg.sv @ORIGINAL@/qf_pps_discipline.sv @MUTANT@/qf_pps_discipline.sv M14_miter.sv --top M14_miter
search: read_slang -D OUTPUTS_ONLY @ORIGINAL@/qf_pkg.sv @ORIGINAL@/qf_pps_discipline.sv @MUTANT@/qf_pps_discipline.sv M14_miter.sv --top M14_miter
control: read_slang -D OUTPUTS_ONLY @ORIGINAL@/qf_pkg.sv @ORIGINAL@/qf_pps_discipline.sv @CONTROL@/qf_pps_discipline.sv M14_miter.sv --top M14_miter
prep -top M14_miter

[files]
@HERE@/M14_miter.sv
