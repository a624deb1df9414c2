UNIT_TESTS += passage
passage_TOP := tb_passage_top
passage_FLIST := dv/unit/passage/passage.f
passage_CPP := dv/unit/passage/tb_passage.cpp
passage_ARGS := +seed=1
passage_DEPS := dv/model/passage_model.h dv/unit/passage/tb_passage_top.sv

# Centre error of the channel rules on the double-precision model, before any RTL run
.PHONY: passage-model
passage-model: $(BUILD)/model/passage_study
	@mkdir -p $(BUILD)/logs
	@$(BUILD)/model/passage_study 100 12 2>&1 | tee $(BUILD)/logs/passage-model.log; test $${PIPESTATUS[0]} -eq 0

$(BUILD)/model/passage_study: dv/model/passage_study.cpp dv/model/frontend_fir_coef.h dv/model/passage_model.h
	@mkdir -p $(BUILD)/model
	$(CXX) -O2 -std=c++17 -Idv/model dv/model/passage_study.cpp -o $@
