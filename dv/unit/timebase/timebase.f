-f rtl/common/common.f
-f rtl/timebase/timebase.f
dv/unit/timebase/tb_timebase_top.sv
