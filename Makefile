# Qufu-BTM build and verification

SHELL := /bin/bash
JOBS ?= $(shell nproc)
BUILD ?= build
SEED ?= 1

include tools/sim.mk
-include tools/synth.mk

RTL_FLIST := rtl/qf_top.f
SIM_FLIST := rtl/qf_sim.f
RTL_SOURCES := $(wildcard rtl/*/*.sv rtl/*/*/*.sv rtl/*.f rtl/*/*.f)

VERILATE_FLAGS := --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT --error-limit 50 \
  -CFLAGS "-O2 -std=c++17 -I$(abspath dv/common) -I$(abspath dv/model)"

UNIT_TESTS :=
TOP_TESTS :=
include $(wildcard dv/unit/*/unit.mk)
include $(wildcard dv/top/top.mk)

.PHONY: all ci lint test elab coverage mutants mutants-ci synth pnr model clean

all: lint test

# Unit testbenches: each dv/unit/NAME/unit.mk sets NAME_TOP, NAME_FLIST, NAME_CPP and NAME_ARGS
define unit_rules
$(BUILD)/unit/$(1)/tb: $$($(1)_CPP) $$($(1)_FLIST) $(RTL_SOURCES) $(wildcard dv/common/*.h) $$($(1)_DEPS)
	@mkdir -p $(BUILD)/unit/$(1)
	$(SIM_VERILATE) $(VERILATE_FLAGS) $$($(1)_VFLAGS) --top-module $$($(1)_TOP) -f $$($(1)_FLIST) \
	  $$(abspath $$($(1)_CPP)) --Mdir $(BUILD)/unit/$(1) -o tb > $(BUILD)/unit/$(1)/build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit/$(1)/build.log; exit 1; }

.PHONY: unit-$(1)
unit-$(1): $(BUILD)/unit/$(1)/tb
	@mkdir -p $(BUILD)/logs
	@echo "== unit $(1)"
	@$(BUILD)/unit/$(1)/tb +verilator+rand+reset+2 +verilator+seed+$(SEED) $$($(1)_ARGS) 2>&1 | tee $(BUILD)/logs/unit-$(1).log; \
	  test $$$${PIPESTATUS[0]} -eq 0
endef
$(foreach u,$(UNIT_TESTS),$(eval $(call unit_rules,$(u))))

test-units: $(addprefix unit-,$(UNIT_TESTS))

# Top-level tests: dv/top/top.mk sets TOP_CPP, TOP_TESTS and NAME_ARGS for each test
$(BUILD)/top/tb: $(TOP_CPP) $(RTL_SOURCES) $(wildcard dv/common/*.h dv/top/*/*.h dv/model/*/*.h)
	@mkdir -p $(BUILD)/top
	$(SIM_VERILATE) $(VERILATE_FLAGS) -CFLAGS "-I$(abspath dv/top) -I$(abspath dv/model)" \
	  --top-module qf_top -f $(SIM_FLIST) $(abspath $(TOP_CPP)) --Mdir $(BUILD)/top -o tb \
	  > $(BUILD)/top/build.log 2>&1 || { tail -40 $(BUILD)/top/build.log; exit 1; }

define top_rules
.PHONY: top-$(1)
top-$(1): $(BUILD)/top/tb
	@mkdir -p $(BUILD)/logs
	@echo "== top $(1)"
	@$(BUILD)/top/tb +verilator+rand+reset+2 +verilator+seed+$(SEED) +test=$$(firstword $$(subst ., ,$(1))) $$($(1)_ARGS) 2>&1 \
	  | tee $(BUILD)/logs/top-$(1).log; test $$$${PIPESTATUS[0]} -eq 0
endef
$(foreach t,$(TOP_TESTS),$(eval $(call top_rules,$(t))))

test-top: $(addprefix top-,$(TOP_TESTS))

# Run every test, then judge the suite from the closing lines of the logs
ALL_TEST_TARGETS := $(addprefix unit-,$(UNIT_TESTS)) $(addprefix top-,$(TOP_TESTS))
test:
	@rm -rf $(BUILD)/logs
	-@$(MAKE) -k -j$(JOBS) --output-sync=target --no-print-directory $(ALL_TEST_TARGETS)
	@python3 dv/report_tests.py $(BUILD)/logs doc/known_issues.rst $(ALL_TEST_TARGETS)

# The per-landing checks
ci: lint elab test mutants-ci

# Planted faults: the table is drawn once and rows are only added
MUTANT_UNITS ?=
mutants:
	python3 dv/mutants/run_mutants.py --jobs $(JOBS)

mutants-ci:
	python3 dv/mutants/run_mutants.py --jobs $(JOBS) --units "$(MUTANT_UNITS)"

# Lint the shipped build with both front ends
lint:
	@echo "== lint: verilator -Wall"
	verilator --lint-only -Wall --top-module qf_top rtl/lint/waivers.vlt -f $(SIM_FLIST)
	@echo "== lint: slang"
	slang --top qf_top -Weverything -f $(SIM_FLIST)
	@echo "lint: 2 passed, 0 failed"

clean:
	rm -rf $(BUILD)
