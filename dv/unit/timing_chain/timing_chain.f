-f rtl/common/common.f
-f rtl/frontend/frontend.f
-f rtl/carrier/carrier.f
-f rtl/timing/timing.f
rtl/timebase/qf_event_comp.sv
dv/unit/timing_chain/tb_timing_chain_top.sv
