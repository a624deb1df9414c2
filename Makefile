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

.PHONY: all lint test elab coverage mutants synth pnr model clean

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

clean:
	rm -rf $(BUILD)
