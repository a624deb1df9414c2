UNIT_TESTS += timing_reset timing_reset_offset
timing_reset_TOP := tb_timing_reset_top
timing_reset_FLIST := dv/unit/timing_reset/timing_reset.f
timing_reset_CPP := dv/unit/timing_reset/tb_timing_reset.cpp dv/model/timing_model.cpp
timing_reset_DEPS := dv/model/timing_model.h dv/model/timing_model.cpp dv/unit/timing/tb_timing_top.sv \
  dv/unit/timing_reset/tb_timing_reset_top.sv
timing_reset_ARGS := +seed=1 +jitter_offset=0
timing_reset_offset_BIN := timing_reset
timing_reset_offset_ARGS := +seed=1 +jitter_offset=5000

# The reference slip case with the strobe free runs apart from the other cases
UNIT_TESTS += timing_reset_slip timing_reset_slip_offset
timing_reset_slip_BIN := timing_reset
timing_reset_slip_ARGS := +seed=1 +jitter_offset=0 +reference_slip_only=1
timing_reset_slip_offset_BIN := timing_reset
timing_reset_slip_offset_ARGS := +seed=1 +jitter_offset=5000 +reference_slip_only=1

# A drop of carrier lock while the candidate is confirmed runs apart from the other cases
UNIT_TESTS += timing_reset_release
timing_reset_release_BIN := timing_reset
timing_reset_release_ARGS := +seed=1 +jitter_offset=5000 +release_only=1
