TIMING_CHAIN_TESTS := clean noise lock winding slip hold winding_exact
UNIT_TESTS += $(addprefix timing_chain_,$(TIMING_CHAIN_TESTS))

$(foreach t,$(TIMING_CHAIN_TESTS),$(eval timing_chain_$(t)_TOP := tb_timing_chain_top))
$(foreach t,$(TIMING_CHAIN_TESTS),$(eval timing_chain_$(t)_BIN := timing_chain))
$(foreach t,$(TIMING_CHAIN_TESTS),$(eval timing_chain_$(t)_FLIST := dv/unit/timing_chain/timing_chain.f))
$(foreach t,$(TIMING_CHAIN_TESTS),$(eval timing_chain_$(t)_CPP := dv/unit/timing_chain/tb_timing_chain.cpp dv/model/stim/stim.cpp))
$(foreach t,$(TIMING_CHAIN_TESTS),$(eval timing_chain_$(t)_DEPS := dv/model/stim/stim.h))

timing_chain_clean_ARGS := +test=clean +positions=10
timing_chain_noise_ARGS := +test=noise +bits=1600
timing_chain_lock_ARGS := +test=lock +passages=160
timing_chain_winding_ARGS := +test=winding +positions=4 +bits=1000 +step_shift=2
timing_chain_winding_exact_ARGS := +test=winding_exact +positions=40 +step_shift=2
timing_chain_slip_ARGS := +test=slip +bits=4000 +runs=6
timing_chain_hold_ARGS := +test=hold +bits=8000 +tail=1024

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

# Acquisition time of the loop models from field onset, with each acquisition of the symbol timing
$(BUILD)/loops/acquisition_study: dv/unit/timing_chain/acquisition_study.cpp dv/model/timing_model.cpp \
  dv/model/timing_model.h dv/model/carrier_model.cpp dv/model/carrier_model.h dv/model/frontend_model.h \
  dv/model/stim/stim.cpp dv/model/stim/stim.h
	@mkdir -p $(BUILD)/loops
	$(CXX) -O2 -std=c++17 -Wall -I dv/common -I dv/model dv/unit/timing_chain/acquisition_study.cpp \
	  dv/model/timing_model.cpp dv/model/carrier_model.cpp dv/model/stim/stim.cpp -o $@

.PHONY: timing-acquisition-study
timing-acquisition-study: $(BUILD)/loops/acquisition_study
	@mkdir -p $(BUILD)/logs
	@{ $(BUILD)/loops/acquisition_study +passages=300 && \
	  $(BUILD)/loops/acquisition_study +passages=300 +bits=300 +preamble=0 +variant=2 && \
	  $(BUILD)/loops/acquisition_study +passages=90 +bits=2000 +noise_only=1 +variant=2; } 2>&1 \
	  | tee $(BUILD)/logs/timing-acquisition-study.log; test $${PIPESTATUS[0]} -eq 0

# False-move rate, true moves and bit errors of the strobe slaved to the carrier reference
$(BUILD)/loops/strobe_study: dv/unit/timing_chain/strobe_study.cpp dv/model/timing_model.cpp \
  dv/model/timing_model.h dv/model/carrier_model.cpp dv/model/carrier_model.h dv/model/frontend_model.h \
  dv/model/stim/stim.cpp dv/model/stim/stim.h
	@mkdir -p $(BUILD)/loops
	$(CXX) -O2 -std=c++17 -Wall -I dv/common -I dv/model dv/unit/timing_chain/strobe_study.cpp \
	  dv/model/timing_model.cpp dv/model/carrier_model.cpp dv/model/stim/stim.cpp -o $@

.PHONY: timing-strobe-study
STROBE_STUDY_RUNS := +ebn0_centi_db=620,+bits=52000 +ebn0_centi_db=1000,+bits=20000 +ebn0_centi_db=1200,+bits=20000 \
  +ebn0_centi_db=620,+bits=20000,+displace_every=700,+check_moves=0 \
  +ebn0_centi_db=1200,+bits=20000,+displace_every=700,+check_moves=0 \
  +ebn0_centi_db=1200,+bits=8000,+steps=7 +ebn0_centi_db=1200,+bits=8000,+winding=1 \
  +ebn0_centi_db=620,+bits=4000,+runs=8 +ebn0_centi_db=1200,+bits=4000,+runs=4,+winding=1 \
  +ebn0_centi_db=1200,+bits=8000,+walk_every=700,+walk_centibits=400,+check_moves=0 \
  +ebn0_centi_db=1200,+bits=8000,+walk_every=700,+walk_centibits=1600,+check_moves=0
timing-strobe-study: $(BUILD)/loops/strobe_study
	@mkdir -p $(BUILD)/logs
	@status=0; for run in $(STROBE_STUDY_RUNS); do \
	  $(BUILD)/loops/strobe_study $$(echo $$run | tr ',' ' ') || status=1; \
	done 2>&1 | tee $(BUILD)/logs/timing-strobe-study.log; \
	! grep -q "FAIL" $(BUILD)/logs/timing-strobe-study.log
