-f rtl/common/common.f
-f rtl/common/sim.f
-f rtl/combiner/combiner.f
dv/unit/combiner/tb_combiner_top.sv
