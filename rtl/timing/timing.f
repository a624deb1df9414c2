rtl/timing/qf_st_acquire.sv
rtl/timing/qf_st_phase.sv
rtl/timing/qf_st_refine.sv
rtl/timing/qf_st_quality.sv
rtl/timing/qf_st_strobe.sv
rtl/timing/qf_symbol_timing.sv
