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
proof: read_slang @ORIGINAL@/qf_pkg.sv @ORIGINAL@/qf_passage_envelope.sv @ORIGINAL@/qf_divider.sv @ORIGINAL@/qf_passage_chan.sv @MUTANT@/qf_passage_chan.sv M17_miter.sv --top M17_miter
search: read_slang -D OUTPUTS_ONLY @ORIGINAL@/qf_pkg.sv @ORIGINAL@/qf_passage_envelope.sv @ORIGINAL@/qf_divider.sv @ORIGINAL@/qf_passage_chan.sv @MUTANT@/qf_passage_chan.sv M17_miter.sv --top M17_miter
control: read_slang -D OUTPUTS_ONLY @ORIGINAL@/qf_pkg.sv @ORIGINAL@/qf_passage_envelope.sv @ORIGINAL@/qf_divider.sv @ORIGINAL@/qf_passage_chan.sv @CONTROL@/qf_passage_chan.sv M17_miter.sv --top M17_miter
prep -top M17_miter

[files]
@HERE@/M17_miter.sv
