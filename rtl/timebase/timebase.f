rtl/timebase/qf_event_comp.sv
rtl/timebase/qf_time_counter.sv
rtl/timebase/qf_pps_discipline.sv
rtl/timebase/qf_timebase.sv
