[gold]
read_slang @ROOT@/rtl/pkg/qf_pkg.sv @ROOT@/rtl/voter/qf_voter_compare.sv --top qf_voter_compare
prep -top qf_voter_compare

[gate]
read_slang @ROOT@/rtl/pkg/qf_pkg.sv @MUTANT@/rtl/voter/qf_voter_compare.sv --top qf_voter_compare
prep -top qf_voter_compare

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
