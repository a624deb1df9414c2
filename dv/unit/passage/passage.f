-f rtl/common/common.f
rtl/timebase/qf_event_comp.sv
-f rtl/passage/passage.f
dv/unit/passage/tb_passage_top.sv
