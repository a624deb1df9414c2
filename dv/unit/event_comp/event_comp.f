-f rtl/common/common.f
rtl/timebase/qf_event_comp.sv
dv/unit/event_comp/tb_event_comp_top.sv
