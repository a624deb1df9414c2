-f rtl/common/common.f
-f rtl/monitor/monitor.f
dv/unit/monitor/tb_monitor_top.sv
