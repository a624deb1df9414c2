[gold]
read_slang @ROOT@/rtl/pkg/qf_pkg.sv @ROOT@/rtl/voter/qf_voter_compare.sv --top qf_voter_compare
prep -top qf_voter_compare

[gate]
read_slang @ROOT@/rtl/pkg/qf_pkg.sv @MUTANT@/rtl/voter/qf_voter_compare.sv --top qf_voter_compare
prep -top qf_voter_compare

# Try each partition with Yosys's SAT solver first, which takes a fraction of the time of a proof run
# of its own, and fall back to the proof run for a partition that it leaves open
[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
