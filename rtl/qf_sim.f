-f rtl/qf_top.f
-f rtl/common/sim.f
