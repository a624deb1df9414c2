[gold]
read_slang @ROOT@/rtl/pkg/qf_pkg.sv @ROOT@/rtl/monitor/qf_mon_passage.sv --top qf_mon_passage
prep -top qf_mon_passage

[gate]
read_slang @ROOT@/rtl/pkg/qf_pkg.sv @MUTANT@/rtl/monitor/qf_mon_passage.sv --top qf_mon_passage
prep -top qf_mon_passage

# Try each partition with Yosys's SAT solver first, which takes a fraction of the time of a proof run
# of its own, and fall back to the proof run for a partition that it leaves open
[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
