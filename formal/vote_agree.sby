[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions qf_pkg.sv qf_voter_group.sv qf_voter_centre.sv qf_voter_compare.sv qf_voter_stamps.sv qf_voter_record.sv qf_voter.sv
read_slang -D FORMAL qf_pkg.sv qf_fv_vote_agree.sv --top qf_fv_vote_agree
prep -top qf_fv_vote_agree

[files]
../rtl/pkg/qf_pkg.sv
../rtl/voter/qf_voter_group.sv
../rtl/voter/qf_voter_centre.sv
../rtl/voter/qf_voter_compare.sv
../rtl/voter/qf_voter_stamps.sv
../rtl/voter/qf_voter_record.sv
../rtl/voter/qf_voter.sv
qf_fv_vote_agree.sv
