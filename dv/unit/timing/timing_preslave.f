-f rtl/common/common.f
-f rtl/timing/timing.f
dv/unit/timing/tb_timing_preslave_top.sv
