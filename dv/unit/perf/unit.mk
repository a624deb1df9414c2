UNIT_TESTS += perf
PERF_CYCLES ?= 100000
perf_TOP := qf_top
perf_FLIST := rtl/qf_sim.f
perf_CPP := dv/unit/perf/tb_perf.cpp
perf_ARGS := +seed=1 +cycles=$(PERF_CYCLES)
