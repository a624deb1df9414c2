# Record-flow, passage, time-base and register tests at the top level

TOP_TESTS += flow_clean flow_clean.backpressure flow_phase_step flow_entry_mid flow_false_sync \
  flow_skew flow_skew.two_late flow_overflow flow_reset flow_first_cycle flow_selftest_header
flow_clean.backpressure_ARGS := +ready_percent=30
flow_skew.two_late_ARGS := +part=1

TOP_TESTS += flow_phase_step_bits.plus flow_phase_step_bits.minus
flow_phase_step_bits.plus_ARGS := +offset_hz=5000
flow_phase_step_bits.minus_ARGS := +offset_hz=-5000

TOP_TESTS += flow_stopped flow_passage_split flow_frozen flow_tuned flow_tuned.offset
flow_tuned.offset_ARGS := +offset_hz=-5000

TOP_TESTS += flow_pps.missing flow_pps.jump flow_pps.stop flow_pps.fast
flow_pps.missing_ARGS := +part=0
flow_pps.jump_ARGS := +part=1
flow_pps.stop_ARGS := +part=2
flow_pps.fast_ARGS := +part=3

# pps_enable cleared in every cycle from j + 13 to j + 20 after a good 1PPS edge
TOP_TESTS += flow_pps.enable_clear
flow_pps.enable_clear_ARGS := +part=4

# A good pulse ends an outlier chain, and a pulse within 14 cycles joins no chain
TOP_TESTS += flow_pps.chain_rules
flow_pps.chain_rules_ARGS := +part=5

TOP_TESTS += regs_spec regs_reset regs_access regs_shadow regs_clamp regs_latch regs_irq

FLOW_RANDOM_PARTS := 0 1 2 3 4 5 6 7
TOP_TESTS += $(addprefix flow_random.,$(FLOW_RANDOM_PARTS))
$(foreach p,$(FLOW_RANDOM_PARTS),$(eval flow_random.$(p)_ARGS := +part=$(p)))

# A random scene with repeat combining at depth 4
TOP_TESTS += flow_random.8
flow_random.8_ARGS := +part=8 +depth=4

FLOW_FAULT_PARTS := 0 1 2 3 4 5 6 7 8 9 10 11
TOP_TESTS += $(addprefix flow_faults.,$(FLOW_FAULT_PARTS))
$(foreach p,$(FLOW_FAULT_PARTS),$(eval flow_faults.$(p)_ARGS := +part=$(p)))

# Reference model self-check, which needs no RTL
$(BUILD)/tlm/tlm_check: dv/model/tlm/check/tlm_check.cpp $(wildcard dv/model/tlm/*.h) dv/model/framer_model.h \
  dv/common/tb_check.h
	@mkdir -p $(BUILD)/tlm
	$(CXX) -O2 -std=c++17 -Wall -Wextra -I dv/common -I dv/model dv/model/tlm/check/tlm_check.cpp -o $@

.PHONY: tlm-check
tlm-check: $(BUILD)/tlm/tlm_check
	@mkdir -p $(BUILD)/logs
	@$(BUILD)/tlm/tlm_check 2>&1 | tee $(BUILD)/logs/tlm-check.log; test $${PIPESTATUS[0]} -eq 0
