rtl/monitor/qf_mon_count.sv
rtl/monitor/qf_mon_timer.sv
rtl/monitor/qf_mon_health.sv
rtl/monitor/qf_mon_passage.sv
rtl/monitor/qf_safety_monitor.sv
