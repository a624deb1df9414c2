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

# Carrier ramps of half a turn against the held bit timing, each case in parts of about two
# minutes: two parts of 26 ramps at 12 dB and three of 18 at 6.2 dB for each offset
TIMING_CHAIN_RAMP_PARTS := plus0 plus1 minus0 minus1
TIMING_CHAIN_RAMP_WEAK_PARTS := plus0 plus1 plus2 minus0 minus1 minus2
TIMING_CHAIN_RAMP_TESTS := $(addprefix timing_chain_ramp.,$(TIMING_CHAIN_RAMP_PARTS)) \
  $(addprefix timing_chain_ramp_weak.,$(TIMING_CHAIN_RAMP_WEAK_PARTS))
UNIT_TESTS += $(TIMING_CHAIN_RAMP_TESTS)
$(foreach t,$(TIMING_CHAIN_RAMP_TESTS),$(eval $(t)_TOP := tb_timing_chain_top))
$(foreach t,$(TIMING_CHAIN_RAMP_TESTS),$(eval $(t)_BIN := timing_chain))
$(foreach t,$(TIMING_CHAIN_RAMP_TESTS),$(eval $(t)_FLIST := dv/unit/timing_chain/timing_chain.f))
$(foreach t,$(TIMING_CHAIN_RAMP_TESTS),$(eval $(t)_CPP := dv/unit/timing_chain/tb_timing_chain.cpp dv/model/stim/stim.cpp))
$(foreach t,$(TIMING_CHAIN_RAMP_TESTS),$(eval $(t)_DEPS := dv/model/stim/stim.h))

TIMING_CHAIN_RAMP_ARGS := +test=ramp +ebn0_centi_db=1200 +ramps=26 +bits=12000
TIMING_CHAIN_RAMP_WEAK_ARGS := +test=ramp +ebn0_centi_db=620 +ramps=18 +bits=12000
timing_chain_ramp.plus0_ARGS := $(TIMING_CHAIN_RAMP_ARGS) +offset_hz=5000 +seed=3100
timing_chain_ramp.plus1_ARGS := $(TIMING_CHAIN_RAMP_ARGS) +offset_hz=5000 +seed=3101
timing_chain_ramp.minus0_ARGS := $(TIMING_CHAIN_RAMP_ARGS) +offset_hz=-5000 +seed=3150
timing_chain_ramp.minus1_ARGS := $(TIMING_CHAIN_RAMP_ARGS) +offset_hz=-5000 +seed=3151
timing_chain_ramp_weak.plus0_ARGS := $(TIMING_CHAIN_RAMP_WEAK_ARGS) +offset_hz=5000 +seed=3200
timing_chain_ramp_weak.plus1_ARGS := $(TIMING_CHAIN_RAMP_WEAK_ARGS) +offset_hz=5000 +seed=3201
timing_chain_ramp_weak.plus2_ARGS := $(TIMING_CHAIN_RAMP_WEAK_ARGS) +offset_hz=5000 +seed=3202
timing_chain_ramp_weak.minus0_ARGS := $(TIMING_CHAIN_RAMP_WEAK_ARGS) +offset_hz=-5000 +seed=3250
timing_chain_ramp_weak.minus1_ARGS := $(TIMING_CHAIN_RAMP_WEAK_ARGS) +offset_hz=-5000 +seed=3251
timing_chain_ramp_weak.minus2_ARGS := $(TIMING_CHAIN_RAMP_WEAK_ARGS) +offset_hz=-5000 +seed=3252
