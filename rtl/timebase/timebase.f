rtl/timebase/qf_event_comp.sv
