-f rtl/common/common.f
-f rtl/frontend/frontend.f
-f rtl/carrier/carrier.f
-f rtl/timing/timing.f
-f rtl/combiner/combiner.f
-f rtl/framer/framer.f
-f rtl/voter/voter.f
-f rtl/passage/passage.f
-f rtl/timebase/timebase.f
-f rtl/host/host.f
-f rtl/selftest/selftest.f
-f rtl/monitor/monitor.f
-f rtl/top/top.f
rtl/top/qf_top.sv
