# Gate-level checks of the synthesized top level with Poppy

POPPY ?= poppy
GATE_DIR = $(BUILD)/gate
GATE_NETLIST = $(SYNTH_DIR)/qf_top/qf_top.v
GATE_TB := dv/gate/tb_gate.sv
GATE_TESTS ?= regs_reset regs_access flow_first_cycle

# Cell models of the kit and the register-file model
ASAP7_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS = $(wildcard $(ASAP7_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) $(ASAP7_CELL_DIR)/empty.v
GATE_SOURCES = $(GATE_NETLIST) -f rtl/common/sim.f $(ASAP7_CELL_MODELS)

# Give the netlist and the register-file model a time scale, because the cell models set one
GATE_TIMESCALE := --timescale 1ns/1ps

.PHONY: gate gate-inputs gate-xreset gate-test

# Synthesize, then run every check on the netlist and count the results
GATE_STEPS = gate-xreset $(addprefix gate-test-,$(GATE_TESTS))

gate: synth
	@failed=0; \
	for step in $(GATE_STEPS); do \
	  $(MAKE) --no-print-directory $$step || failed=$$((failed + 1)); \
	done; \
	echo "gate: $$(( $(words $(GATE_STEPS)) - failed )) passed, $$failed failed"; test $$failed -eq 0

# Refuse to start without the simulator, the netlist or the cell models
gate-inputs:
	@command -v $(POPPY) >/dev/null 2>&1 || { echo "gate: $(POPPY) not found"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@test $(words $(wildcard $(ASAP7_CELL_MODELS))) -eq 6 \
	  || { echo "gate: expected 5 RVT cell models and empty.v in $(ASAP7_CELL_DIR)"; exit 1; }
	@test -s $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST), run make synth"; exit 1; }
	@echo "gate: netlist $(GATE_NETLIST) of $$(date -r $(GATE_NETLIST) '+%F %T'), $(POPPY) $$($(POPPY) --version | head -1)"

# Run the netlist from X through reset and check the control outputs
gate-xreset: gate-inputs
	@echo "== gate: netlist from X through reset"
	@mkdir -p $(GATE_DIR)
	@$(POPPY) sim -nospecify $(GATE_TIMESCALE) --top tb_gate --seed $(SEED) $(GATE_TB) $(GATE_SOURCES) 2>&1 \
	  | tee $(GATE_DIR)/xreset.log; test $${PIPESTATUS[0]} -eq 0
	@tail -1 $(GATE_DIR)/xreset.log | grep -Eq '^[1-9][0-9]* passed, 0 failed$$' \
	  || { echo "gate: no passing count line in $(GATE_DIR)/xreset.log"; exit 1; }

# Stop on a missing netlist instead of making one here
$(GATE_NETLIST):
	@echo "gate: no netlist $@, run make synth"; exit 1

# Build the top-level harness on the netlist
$(GATE_DIR)/harness/tb: $(GATE_NETLIST) $(TOP_CPP) $(wildcard dv/common/*.h dv/top/*/*.h dv/model/*/*.h) | gate-inputs
	@mkdir -p $(GATE_DIR)/harness
	$(POPPY) verilate $(VERILATE_FLAGS) $(GATE_TIMESCALE) -CFLAGS "-I$(abspath dv/top) -I$(abspath dv/model)" \
	  --top-module qf_top $(GATE_SOURCES) $(abspath $(TOP_CPP)) --Mdir $(GATE_DIR)/harness -o tb \
	  > $(GATE_DIR)/harness/build.log 2>&1 || { tail -40 $(GATE_DIR)/harness/build.log; exit 1; }

# Run a top-level test through the same harness as the RTL
define gate_test_rules
.PHONY: gate-test-$(1)
gate-test-$(1): $(GATE_DIR)/harness/tb
	@echo "== gate: top-level test $(1) on the netlist"
	@test -n "$(filter $(1),$(TOP_TESTS))" || { echo "gate: no top-level test $(1)"; exit 1; }
	@$(GATE_DIR)/harness/tb +verilator+rand+reset+2 +verilator+seed+$(SEED) +test=$(firstword $(subst ., ,$(1))) \
	  $$($(1)_ARGS) 2>&1 | tee $(GATE_DIR)/test-$(1).log; test $$$${PIPESTATUS[0]} -eq 0
	@tail -1 $(GATE_DIR)/test-$(1).log | grep -Eq '^[1-9][0-9]* passed, 0 failed$$$$' \
	  || { echo "gate: no passing count line in $(GATE_DIR)/test-$(1).log"; exit 1; }
endef
$(foreach t,$(GATE_TESTS),$(eval $(call gate_test_rules,$(t))))

gate-test: $(addprefix gate-test-,$(GATE_TESTS))
