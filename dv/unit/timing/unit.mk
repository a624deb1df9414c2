UNIT_TESTS += timing
timing_TOP := tb_timing_top
timing_FLIST := dv/unit/timing/timing.f
timing_CPP := dv/unit/timing/tb_timing.cpp dv/model/timing_model.cpp
timing_DEPS := dv/model/timing_model.h dv/model/timing_model.cpp
timing_ARGS := +seed=1
