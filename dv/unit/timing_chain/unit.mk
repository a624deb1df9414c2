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
