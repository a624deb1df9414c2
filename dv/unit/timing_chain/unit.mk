TIMING_CHAIN_TESTS := clean noise lock winding slip
UNIT_TESTS += $(addprefix timing_chain_,$(TIMING_CHAIN_TESTS))

$(foreach t,$(TIMING_CHAIN_TESTS),$(eval timing_chain_$(t)_TOP := tb_timing_chain_top))
$(foreach t,$(TIMING_CHAIN_TESTS),$(eval timing_chain_$(t)_BIN := timing_chain))
$(foreach t,$(TIMING_CHAIN_TESTS),$(eval timing_chain_$(t)_FLIST := dv/unit/timing_chain/timing_chain.f))
$(foreach t,$(TIMING_CHAIN_TESTS),$(eval timing_chain_$(t)_CPP := dv/unit/timing_chain/tb_timing_chain.cpp dv/model/stim/stim.cpp))
$(foreach t,$(TIMING_CHAIN_TESTS),$(eval timing_chain_$(t)_DEPS := dv/model/stim/stim.h))

timing_chain_clean_ARGS := +test=clean +positions=10
timing_chain_noise_ARGS := +test=noise +bits=1600
timing_chain_lock_ARGS := +test=lock +passages=100
timing_chain_winding_ARGS := +test=winding +positions=4 +bits=800
timing_chain_slip_ARGS := +test=slip +bits=4000 +runs=6

# Record the carrier loop's reference jitter at 12 dB for the reset testbench's jitter cases
.PHONY: timing-jitter-record
timing-jitter-record: $(BUILD)/$(SIM)/unit/timing_chain/tb
	@mkdir -p dv/tests/cases
	$(BUILD)/$(SIM)/unit/timing_chain/tb +test=jitter +samples=8192 +jitter_file=dv/tests/cases/timing_reference_jitter.txt

# Quality windows of the double-precision loop model, locked and on noise alone, against the lock threshold
$(BUILD)/loops/lock_study: dv/model/loops/loops.cpp dv/model/loops/loops.h dv/model/loops/check/lock_study.cpp \
  dv/model/stim/stim.cpp dv/model/stim/stim.h
	@mkdir -p $(BUILD)/loops
	$(CXX) -O2 -std=c++17 -Wall -I dv/common -I dv/model dv/model/loops/loops.cpp dv/model/stim/stim.cpp \
	  dv/model/loops/check/lock_study.cpp -o $@

.PHONY: timing-lock-study
timing-lock-study: $(BUILD)/loops/lock_study
	@mkdir -p $(BUILD)/logs
	@$(BUILD)/loops/lock_study 2>&1 | tee $(BUILD)/logs/timing-lock-study.log; test $${PIPESTATUS[0]} -eq 0
