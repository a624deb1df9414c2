# Double-precision model of repeat combining: its figures and its own rule checks

COMBINE_MODEL_SOURCES := dv/model/combine_model.cpp dv/model/combine_model.h
COMBINE_CHAIN_SOURCES := dv/model/timing_model.cpp dv/model/timing_model.h dv/model/carrier_model.cpp \
  dv/model/carrier_model.h dv/model/frontend_model.h dv/model/frontend_fir_coef.h dv/model/stim/stim.cpp \
  dv/model/stim/stim.h

# Extra settings of the study, for instance COMBINE_ARGS="scale=4" for four times the default runs
COMBINE_ARGS ?=

$(BUILD)/model/combine_study: dv/model/combine_study.cpp $(COMBINE_MODEL_SOURCES) $(COMBINE_CHAIN_SOURCES) \
  dv/common/tb_check.h
	@mkdir -p $(BUILD)/model
	$(CXX) -O2 -std=c++17 -Wall -pthread -I dv/common -I dv/model dv/model/combine_study.cpp \
	  dv/model/combine_model.cpp dv/model/timing_model.cpp dv/model/carrier_model.cpp dv/model/stim/stim.cpp -o $@

$(BUILD)/model/combine_check: dv/model/combine_check.cpp $(COMBINE_MODEL_SOURCES) dv/common/tb_check.h
	@mkdir -p $(BUILD)/model
	$(CXX) -O2 -std=c++17 -Wall -I dv/common -I dv/model dv/model/combine_check.cpp dv/model/combine_model.cpp -o $@

.PHONY: combine-model combine-model-check
combine-model: $(BUILD)/model/combine_study
	@mkdir -p $(BUILD)/logs
	@$(BUILD)/model/combine_study threads=$(JOBS) $(COMBINE_ARGS) 2>&1 | tee $(BUILD)/logs/combine-model.log; \
	  test $${PIPESTATUS[0]} -eq 0

combine-model-check: $(BUILD)/model/combine_check
	@mkdir -p $(BUILD)/logs
	@$(BUILD)/model/combine_check 2>&1 | tee $(BUILD)/logs/combine-model-check.log; test $${PIPESTATUS[0]} -eq 0
