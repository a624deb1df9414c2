[gold]
read_slang --ignore-assertions @ROOT@/rtl/pkg/qf_pkg.sv @ROOT@/rtl/common/qf_ram_2p.sv @ROOT@/rtl/framer/qf_framer_detect.sv --top qf_framer_detect
prep -flatten -top qf_framer_detect
memory_map
opt_clean

[gate]
read_slang --ignore-assertions @ROOT@/rtl/pkg/qf_pkg.sv @ROOT@/rtl/common/qf_ram_2p.sv @MUTANT@/rtl/framer/qf_framer_detect.sv --top qf_framer_detect
prep -flatten -top qf_framer_detect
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
