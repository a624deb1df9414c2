CARRIER_TESTS := lock step slip loss wrap reset restart
UNIT_TESTS += $(addprefix carrier_,$(CARRIER_TESTS))

$(foreach t,$(CARRIER_TESTS),$(eval carrier_$(t)_TOP := tb_carrier_top))
$(foreach t,$(CARRIER_TESTS),$(eval carrier_$(t)_BIN := carrier))
$(foreach t,$(CARRIER_TESTS),$(eval carrier_$(t)_FLIST := dv/unit/carrier/carrier.f))
$(foreach t,$(CARRIER_TESTS),$(eval carrier_$(t)_CPP := dv/unit/carrier/tb_carrier.cpp dv/model/carrier_model.cpp))
$(foreach t,$(CARRIER_TESTS),$(eval carrier_$(t)_DEPS := dv/model/carrier_model.h))

carrier_lock_ARGS := +test=lock +passages=30
carrier_step_ARGS := +test=step +trials=8
carrier_slip_ARGS := +test=slip +trials=25
carrier_loss_ARGS := +test=loss +bits=10000
carrier_wrap_ARGS := +test=wrap +bits=3000
carrier_reset_ARGS := +test=reset +rounds=6
carrier_restart_ARGS := +test=restart +trials=32

# Loop settings study on the double-precision model
.PHONY: carrier-model
carrier-model: $(BUILD)/model/carrier_study
	@mkdir -p $(BUILD)/logs
	$(BUILD)/model/carrier_study | tee $(BUILD)/logs/carrier-model.log

$(BUILD)/model/carrier_study: dv/model/carrier_study.cpp dv/model/carrier_model.cpp dv/model/carrier_model.h
	@mkdir -p $(BUILD)/model
	$(CXX) -O2 -std=c++17 -Idv/model dv/model/carrier_study.cpp dv/model/carrier_model.cpp -o $@
