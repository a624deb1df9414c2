[gold]
read_slang @ROOT@/rtl/pkg/qf_pkg.sv @ROOT@/rtl/monitor/qf_mon_passage.sv --top qf_mon_passage
prep -top qf_mon_passage

[gate]
read_slang @ROOT@/rtl/pkg/qf_pkg.sv @MUTANT@/rtl/monitor/qf_mon_passage.sv --top qf_mon_passage
prep -top qf_mon_passage

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
