# Top-level testbench: sources, tests and their arguments

# Model self-tests carry their own main and stay out of the testbench
TOP_CPP := $(filter-out %selftest.cpp,$(wildcard dv/top/harness/*.cpp dv/top/tests/*.cpp dv/model/stim/*.cpp \
  dv/model/loops/*.cpp dv/model/tlm/*.cpp))

# Each group of tests registers its names and arguments in its own file
include $(wildcard dv/top/tests/*.mk)

# Stimulus generator self-checks, which need no RTL
$(BUILD)/stim/stim_check: dv/model/stim/stim.cpp dv/model/stim/stim.h dv/model/stim/check/stim_check.cpp dv/common/tb_check.h
	@mkdir -p $(BUILD)/stim
	$(CXX) -O2 -std=c++17 -Wall -I dv/common -I dv/model dv/model/stim/stim.cpp dv/model/stim/check/stim_check.cpp -o $@

.PHONY: stim-check
stim-check: $(BUILD)/stim/stim_check
	@mkdir -p $(BUILD)/logs
	@$(BUILD)/stim/stim_check 2>&1 | tee $(BUILD)/logs/stim-check.log; test $${PIPESTATUS[0]} -eq 0

# Loop model lock times, which need no RTL
$(BUILD)/loops/loops_check: dv/model/loops/loops.cpp dv/model/loops/loops.h dv/model/loops/check/loops_check.cpp \
  dv/model/stim/stim.cpp dv/model/stim/stim.h
	@mkdir -p $(BUILD)/loops
	$(CXX) -O2 -std=c++17 -Wall -I dv/common -I dv/model dv/model/loops/loops.cpp dv/model/stim/stim.cpp \
	  dv/model/loops/check/loops_check.cpp -o $@

.PHONY: loops-check
loops-check: $(BUILD)/loops/loops_check
	@mkdir -p $(BUILD)/logs
	@$(BUILD)/loops/loops_check 2>&1 | tee $(BUILD)/logs/loops-check.log; test $${PIPESTATUS[0]} -eq 0
