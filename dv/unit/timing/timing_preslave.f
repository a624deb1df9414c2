-f dv/unit/timing/timing.f
dv/unit/timing/tb_timing_preslave_top.sv
