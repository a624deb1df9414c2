UNIT_TESTS += timing
timing_TOP := tb_timing_top
timing_FLIST := dv/unit/timing/timing.f
timing_CPP := dv/unit/timing/tb_timing.cpp dv/model/timing_model.cpp
timing_DEPS := dv/model/timing_model.h dv/model/timing_model.cpp dv/unit/timing/tb_timing_top.sv
timing_ARGS := +seed=1

# Crossing loop with the strobe never slaved, against the loop of the specification, and the same
# after a reset that follows a sample at another reference phase
UNIT_TESTS += timing_preslave timing_preslave_reset
timing_preslave_TOP := tb_timing_preslave_top
timing_preslave_FLIST := dv/unit/timing/timing_preslave.f
timing_preslave_CPP := dv/unit/timing/tb_timing_preslave.cpp
timing_preslave_DEPS := dv/unit/timing/tb_timing_top.sv dv/unit/timing/tb_timing_preslave_top.sv
timing_preslave_ARGS := +seed=1
timing_preslave_reset_BIN := timing_preslave
timing_preslave_reset_ARGS := +seed=1 +phase_before_reset=32768
