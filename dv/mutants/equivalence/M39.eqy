[gold]
read_slang --ignore-assertions @ROOT@/rtl/pkg/qf_pkg.sv @ROOT@/rtl/selftest/qf_selftest_sine.sv @ROOT@/rtl/selftest/qf_selftest_efm.sv @ROOT@/rtl/selftest/qf_selftest_telegram.sv @ROOT@/rtl/selftest/qf_selftest_carrier.sv @ROOT@/rtl/selftest/qf_selftest_injector.sv --top qf_selftest_injector
prep -flatten -top qf_selftest_injector
memory_map
opt_clean

[gate]
read_slang --ignore-assertions @ROOT@/rtl/pkg/qf_pkg.sv @ROOT@/rtl/selftest/qf_selftest_sine.sv @ROOT@/rtl/selftest/qf_selftest_efm.sv @ROOT@/rtl/selftest/qf_selftest_telegram.sv @MUTANT@/rtl/selftest/qf_selftest_carrier.sv @ROOT@/rtl/selftest/qf_selftest_injector.sv --top qf_selftest_injector
prep -flatten -top qf_selftest_injector
memory_map
opt_clean

# Try each partition with Yosys's SAT solver first, which takes a fraction of the time of a proof run
# of its own, and fall back to the proof run for a partition that it leaves open
[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
