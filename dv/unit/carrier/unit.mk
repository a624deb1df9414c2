CARRIER_TESTS := lock step slip quiet loss wrap reset reset_first restart
UNIT_TESTS += $(addprefix carrier_,$(CARRIER_TESTS))

$(foreach t,$(CARRIER_TESTS),$(eval carrier_$(t)_TOP := tb_carrier_top))
$(foreach t,$(CARRIER_TESTS),$(eval carrier_$(t)_BIN := carrier))
$(foreach t,$(CARRIER_TESTS),$(eval carrier_$(t)_FLIST := dv/unit/carrier/carrier.f))
$(foreach t,$(CARRIER_TESTS),$(eval carrier_$(t)_CPP := dv/unit/carrier/tb_carrier.cpp dv/model/carrier_model.cpp))
$(foreach t,$(CARRIER_TESTS),$(eval carrier_$(t)_DEPS := dv/model/carrier_model.h))

carrier_lock_ARGS := +test=lock +passages=30
carrier_step_ARGS := +test=step +trials=8
carrier_quiet_ARGS := +test=quiet +bits=50000

# The slip detection figures need about 5,000 steps for their stated bounds, which takes about
# ten minutes, so the suite runs 416 steps against bounds widened by twice their sampling spread
carrier_slip_ARGS := +test=slip +trials=52 +small_trials=20 +far_trials=40 +min_slips=400 +points=8 +far_percent=85
carrier_slip_target_ARGS := +test=slip +trials=624 +small_trials=80 +far_trials=400 +min_slips=4000 \
  +points=5 +far_percent=90
carrier_loss_ARGS := +test=loss +bits=10000
carrier_wrap_ARGS := +test=wrap +bits=3000
carrier_reset_ARGS := +test=reset +rounds=6
carrier_reset_first_ARGS := +test=reset_first +rounds=13
carrier_restart_ARGS := +test=restart +trials=32

# Slip detection figures at their stated bounds, outside the suite
.PHONY: carrier-slip-target
carrier-slip-target: build-unit-carrier_slip
	@mkdir -p $(BUILD)/logs
	@echo "== carrier slip target"
	@$(SIM_BUILD)/unit/carrier/tb +verilator+rand+reset+2 +verilator+seed+$(SEED) $(carrier_slip_target_ARGS) 2>&1 \
	  | tee $(BUILD)/logs/carrier-slip-target.log; test $${PIPESTATUS[0]} -eq 0

# Loop settings study on the double-precision model, and its slip detector part alone
.PHONY: carrier-model carrier-slip-model
carrier-model: $(BUILD)/model/carrier_study
	@mkdir -p $(BUILD)/logs
	$(BUILD)/model/carrier_study threads=$(JOBS) | tee $(BUILD)/logs/carrier-model.log

carrier-slip-model: $(BUILD)/model/carrier_study
	@mkdir -p $(BUILD)/logs
	$(BUILD)/model/carrier_study part=slip threads=$(JOBS) quiet_bits=12000000 slip_trials=8400 \
	  | tee $(BUILD)/logs/carrier-slip-model.log

$(BUILD)/model/carrier_study: dv/model/carrier_study.cpp dv/model/carrier_model.cpp dv/model/carrier_model.h
	@mkdir -p $(BUILD)/model
	$(CXX) -O2 -std=c++17 -pthread -Idv/model dv/model/carrier_study.cpp dv/model/carrier_model.cpp -o $@
