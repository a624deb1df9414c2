-f dv/unit/timing/timing.f
dv/unit/timing_reset/tb_timing_reset_top.sv
