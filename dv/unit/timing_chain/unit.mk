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

# Each run of the strobe study is a part of its own, so that the parts run in parallel. The runs with
# walks, ramps or displacements check that no locked stamp lies a candidate off more than the watch
# bound after the first stamp off of its event.
STROBE_WATCH_BOUND ?= 256
STROBE_EVENTS := +check_moves=0 +spread=250 +bound=$(STROBE_WATCH_BOUND) +pb_bound_micro=50000
STROBE_STUDY_RUNS := +ebn0_centi_db=620,+bits=52000 +ebn0_centi_db=1000,+bits=20000 +ebn0_centi_db=1200,+bits=20000 \
  +ebn0_centi_db=620,+bits=20000,+displace_every=500,+check_moves=0,+bound=$(STROBE_WATCH_BOUND) \
  +ebn0_centi_db=1200,+bits=20000,+displace_every=500,+check_moves=0,+bound=$(STROBE_WATCH_BOUND) \
  +ebn0_centi_db=1200,+bits=8000,+steps=7 +ebn0_centi_db=1200,+bits=8000,+winding=1 \
  +ebn0_centi_db=620,+bits=4000,+runs=8 +ebn0_centi_db=1200,+bits=4000,+runs=4,+winding=1 \
  +ebn0_centi_db=1200,+bits=16000,+walk_every=500,+walk_centibits=400 \
  +ebn0_centi_db=1200,+bits=16000,+walk_every=500,+walk_centibits=1600 \
  +ebn0_centi_db=1200,+bits=16000,+walk_every=500,+walk_centibits=6400 \
  +ebn0_centi_db=620,+bits=16000,+walk_every=500,+walk_centibits=1600 \
  +ebn0_centi_db=1200,+bits=16000,+carrier_every=500,+carrier_centibits=400 \
  +ebn0_centi_db=1200,+bits=16000,+carrier_every=500,+carrier_centibits=1600 \
  +ebn0_centi_db=1200,+bits=16000,+carrier_every=500,+carrier_centibits=6400 \
  +ebn0_centi_db=620,+bits=16000,+carrier_every=500,+carrier_centibits=1600 \
  +ebn0_centi_db=620,+bits=16000,+carrier_every=500,+carrier_centibits=6400 \
  +ebn0_centi_db=1200,+bits=16000,+ramp_every=500 +ebn0_centi_db=620,+bits=16000,+ramp_every=500 \
  +ebn0_centi_db=1200,+bits=16000,+ramp_every=500,+winding=1 \
  +ebn0_centi_db=1200,+bits=16000,+carrier_every=500,+carrier_centibits=1600,+winding=1
STROBE_STUDY_PARTS := $(shell seq 0 $$(($(words $(STROBE_STUDY_RUNS)) - 1)))
strobe_run = $(subst $(comma), ,$(word $(1),$(STROBE_STUDY_RUNS))) \
  $(if $(or $(findstring walk_every,$(word $(1),$(STROBE_STUDY_RUNS))),$(findstring ramp_every,$(word $(1),$(STROBE_STUDY_RUNS))),$(findstring carrier_every,$(word $(1),$(STROBE_STUDY_RUNS)))),$(STROBE_EVENTS))
comma := ,

.PHONY: timing-strobe-study $(addprefix timing-strobe-study.,$(STROBE_STUDY_PARTS))
$(foreach n,$(STROBE_STUDY_PARTS),$(eval timing-strobe-study.$(n): $(BUILD)/loops/strobe_study ; \
  @mkdir -p $(BUILD)/logs; $(BUILD)/loops/strobe_study $(call strobe_run,$(shell echo $$(($(n) + 1)))) \
  2>&1 | tee $(BUILD)/logs/timing-strobe-study.$(n).log; test $$$${PIPESTATUS[0]} -eq 0))

# Run the parts and judge them all, so that one failing part does not hide the others
timing-strobe-study: $(BUILD)/loops/strobe_study
	@rm -f $(BUILD)/logs/timing-strobe-study.*.log
	-@$(MAKE) -k -j$(JOBS) --output-sync=target --no-print-directory $(addprefix timing-strobe-study.,$(STROBE_STUDY_PARTS))
	@cat $(addprefix $(BUILD)/logs/timing-strobe-study.,$(addsuffix .log,$(STROBE_STUDY_PARTS))) \
	  > $(BUILD)/logs/timing-strobe-study.log
	@parts=$(words $(STROBE_STUDY_PARTS)); passed=$$(grep -l "[1-9][0-9]* passed, 0 failed" \
	  $(addprefix $(BUILD)/logs/timing-strobe-study.,$(addsuffix .log,$(STROBE_STUDY_PARTS))) | wc -l); \
	  echo "timing-strobe-study: $$passed of $$parts parts passed"; test $$passed -eq $$parts

# Carrier ramps of half a turn against the held bit timing, each case in parts of at most about
# three minutes on the simulator: two parts of 26 ramps at 12 dB and four of 14 at 6.2 dB for each
# offset. The first part at each offset and the fast ramps run on every landing, and the other
# parts before a release.
TIMING_CHAIN_RAMP_PARTS := plus0 plus1 minus0 minus1
TIMING_CHAIN_RAMP_WEAK_PARTS := plus0 plus1 plus2 plus3 minus0 minus1 minus2 minus3 fast
TIMING_CHAIN_RAMP_TESTS := $(addprefix timing_chain_ramp.,$(TIMING_CHAIN_RAMP_PARTS)) \
  $(addprefix timing_chain_ramp_weak.,$(TIMING_CHAIN_RAMP_WEAK_PARTS))
TIMING_CHAIN_RAMP_RELEASE := $(addprefix timing_chain_ramp.,plus1 minus1) \
  $(addprefix timing_chain_ramp_weak.,plus1 plus2 plus3 minus1 minus2 minus3)
UNIT_TESTS += $(filter-out $(TIMING_CHAIN_RAMP_RELEASE),$(TIMING_CHAIN_RAMP_TESTS))
RELEASE_UNIT_TESTS += $(TIMING_CHAIN_RAMP_RELEASE)
$(foreach t,$(TIMING_CHAIN_RAMP_TESTS),$(eval $(t)_BIN := timing_chain))

TIMING_CHAIN_RAMP_ARGS := +test=ramp +ebn0_centi_db=1200 +ramps=26 +bits=12000
TIMING_CHAIN_RAMP_WEAK_ARGS := +test=ramp +ebn0_centi_db=620 +ramps=14 +bits=12000
timing_chain_ramp.plus0_ARGS := $(TIMING_CHAIN_RAMP_ARGS) +offset_hz=5000 +seed=3100
timing_chain_ramp.plus1_ARGS := $(TIMING_CHAIN_RAMP_ARGS) +offset_hz=5000 +seed=3101
timing_chain_ramp.minus0_ARGS := $(TIMING_CHAIN_RAMP_ARGS) +offset_hz=-5000 +seed=3150
timing_chain_ramp.minus1_ARGS := $(TIMING_CHAIN_RAMP_ARGS) +offset_hz=-5000 +seed=3151
timing_chain_ramp_weak.plus0_ARGS := $(TIMING_CHAIN_RAMP_WEAK_ARGS) +offset_hz=5000 +seed=3200
timing_chain_ramp_weak.plus1_ARGS := $(TIMING_CHAIN_RAMP_WEAK_ARGS) +offset_hz=5000 +seed=3201
timing_chain_ramp_weak.plus2_ARGS := $(TIMING_CHAIN_RAMP_WEAK_ARGS) +offset_hz=5000 +seed=3202
timing_chain_ramp_weak.plus3_ARGS := $(TIMING_CHAIN_RAMP_WEAK_ARGS) +offset_hz=5000 +seed=3203
timing_chain_ramp_weak.minus0_ARGS := $(TIMING_CHAIN_RAMP_WEAK_ARGS) +offset_hz=-5000 +seed=3250
timing_chain_ramp_weak.minus1_ARGS := $(TIMING_CHAIN_RAMP_WEAK_ARGS) +offset_hz=-5000 +seed=3251
timing_chain_ramp_weak.minus2_ARGS := $(TIMING_CHAIN_RAMP_WEAK_ARGS) +offset_hz=-5000 +seed=3252
timing_chain_ramp_weak.minus3_ARGS := $(TIMING_CHAIN_RAMP_WEAK_ARGS) +offset_hz=-5000 +seed=3253

# Faster ramps at 6.2 dB, which slip the carrier loop further and drop its lock under a confirmed
# strobe, kept apart from the four parts of the case
timing_chain_ramp_weak.fast_ARGS := +test=ramp +ebn0_centi_db=620 +ramps=10 +bits=7000 +offset_hz=-5000 +seed=3250 \
  +against_shortest=32 +against_longest=64 +along_shortest=64 +along_longest=96

# The noise, slip, lock and hold cases on the low-pass path with step_shift 2, which a block whose
# other channels have a winding must use. Each takes two minutes or more on the simulator, so they
# run in the release runs, on the harness of the chain tests with the arguments of their twins.
TIMING_CHAIN_STEP2_TESTS := $(addprefix timing_chain_,$(addsuffix _step2,noise slip lock hold))
RELEASE_UNIT_TESTS += $(TIMING_CHAIN_STEP2_TESTS)
$(foreach t,$(TIMING_CHAIN_STEP2_TESTS),$(eval $(t)_BIN := timing_chain))
$(foreach t,$(TIMING_CHAIN_STEP2_TESTS),$(eval $(t)_ARGS = $$($(t:_step2=)_ARGS) +step_shift=2))
