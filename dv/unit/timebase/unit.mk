UNIT_TESTS += timebase
timebase_TOP := tb_timebase_top
timebase_FLIST := dv/unit/timebase/timebase.f
timebase_CPP := dv/unit/timebase/tb_timebase.cpp
timebase_ARGS := +seed=1
timebase_DEPS := dv/unit/timebase/tb_timebase_top.sv
