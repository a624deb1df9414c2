# Qufu-BTM build and verification

SHELL := /bin/bash
JOBS ?= $(shell nproc)
BUILD ?= build
SEED ?= 1

include tools/sim.mk
-include tools/synth.mk
-include tools/pnr.mk

RTL_FLIST := rtl/qf_top.f
SIM_FLIST := rtl/qf_sim.f
RTL_SOURCES := $(wildcard rtl/*/*.sv rtl/*/*/*.sv rtl/*.f rtl/*/*.f)

VERILATE_FLAGS := --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT --error-limit 50 \
  -CFLAGS "-O2 -std=c++17 -I$(abspath dv/common) -I$(abspath dv/model)"

# Verilator's make file puts its own -Os after the -CFLAGS above on the testbench sources, so the
# level is set through its variables instead. Link-time optimization inlines the assertion control
# queries, which every assertion makes on every cycle, into the model.
VERILATOR_SPEED_FLAGS := -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2" -CFLAGS -flto=auto -LDFLAGS "-O2 -flto=auto"

UNIT_TESTS :=
TOP_TESTS :=
TARGET_TESTS :=
RELEASE_UNIT_TESTS :=
RELEASE_TOP_TESTS :=
include $(wildcard dv/unit/*/unit.mk)
include $(wildcard dv/top/top.mk)
include dv/model/combine.mk
include $(wildcard formal/formal.mk)

# Gate-level checks of the synthesized netlist, which need the top-level sources above
-include tools/gate.mk

.PHONY: all ci lint test targets release-tests elab coverage mutants mutants-ci synth pnr model clean

all: lint test

# Unit testbenches: each dv/unit/NAME/unit.mk sets NAME_TOP, NAME_FLIST, NAME_CPP and NAME_ARGS.
# Tests that share one harness name it in NAME_BIN, so it is built once.
SIM_BUILD := $(BUILD)/$(SIM)
ALL_UNIT_TESTS := $(UNIT_TESTS) $(RELEASE_UNIT_TESTS)
unit_bin = $(or $($(1)_BIN),$(1))
UNIT_BINS := $(sort $(foreach t,$(ALL_UNIT_TESTS),$(call unit_bin,$(t))))
bin_owner = $(firstword $(foreach t,$(ALL_UNIT_TESTS),$(if $(filter $(1),$(call unit_bin,$(t))),$(t))))

# Every unit and top-level run appends its seconds and name to this list
TEST_TIMES ?= $(BUILD)/logs/times.txt
longest_tests = echo "longest tests, seconds:"; sort -rn $(1) | head -10

define bin_rules
$(SIM_BUILD)/unit/$(1)/tb: $$($(2)_CPP) $$($(2)_FLIST) $(RTL_SOURCES) $(wildcard dv/common/*.h) $$($(2)_DEPS)
	@mkdir -p $(SIM_BUILD)/unit/$(1)
	$(SIM_VERILATE) $(VERILATE_FLAGS) $$($(2)_VFLAGS) --top-module $$($(2)_TOP) -f $$($(2)_FLIST) \
	  $$(abspath $$($(2)_CPP)) --Mdir $(SIM_BUILD)/unit/$(1) -o tb > $(SIM_BUILD)/unit/$(1)/build.log 2>&1 \
	  || { tail -40 $(SIM_BUILD)/unit/$(1)/build.log; exit 1; }
endef
$(foreach b,$(UNIT_BINS),$(eval $(call bin_rules,$(b),$(call bin_owner,$(b)))))

# Coverage builds, which the unit and top-level runs below also use
include dv/coverage/coverage.mk

# Within make test each unit test runs once, on its harness with coverage counters, and both its
# verdict and its coverage come from that run. A single test runs on the simulator's harness
# (UNIT_COVERAGE=0).
UNIT_COVERAGE ?= 0
unit_counted := $(filter 1,$(UNIT_COVERAGE))
unit_tb = $(if $(unit_counted),$(COV_DIR),$(SIM_BUILD))/unit/$(call unit_bin,$(1))/tb
unit_cov_file = $(if $(unit_counted),+verilator+coverage+file+$(COV_DIR)/run/unit-$(1)/coverage.dat)

define unit_rules
.PHONY: unit-$(1) build-unit-$(1)
build-unit-$(1): $(call unit_tb,$(1))

unit-$(1): $(call unit_tb,$(1))
	@mkdir -p $(BUILD)/logs $(if $(unit_counted),$(COV_DIR)/run/unit-$(1))
	@echo "== unit $(1)"
	@start=$$$$(date +%s); \
	  $(call unit_tb,$(1)) +verilator+rand+reset+2 +verilator+seed+$(SEED) $$($(1)_ARGS) $(call unit_cov_file,$(1)) \
	  2>&1 | tee $(BUILD)/logs/unit-$(1).log; status=$$$${PIPESTATUS[0]}; \
	  echo "$$$$(($$$$(date +%s) - start)) unit-$(1)" >> $(TEST_TIMES); test $$$$status -eq 0
endef
$(foreach u,$(ALL_UNIT_TESTS),$(eval $(call unit_rules,$(u))))

test-units: $(addprefix unit-,$(UNIT_TESTS))

# Top-level tests: dv/top/top.mk sets TOP_CPP, TOP_TESTS and NAME_ARGS for each test.
# The harness is built twice, with coverage counters and without, each in its own folder. A test
# named in COUNTED_TOP_TESTS runs on the counted build and writes its counters for the coverage
# step. Make test counts the tests of COV_TOP_TESTS, and TOP_COVERAGE=1 counts every test.
TOP_COVERAGE ?= 0
COUNTED_TOP_TESTS ?= $(if $(filter 1,$(TOP_COVERAGE)),$(TOP_TESTS) $(TARGET_TESTS) $(RELEASE_TOP_TESTS))
top_counted = $(filter $(1),$(COUNTED_TOP_TESTS))
TOP_PLAIN_BUILD := $(BUILD)/$(TOP_SIM)
TOP_COUNTED_BUILD := $(BUILD)/$(TOP_SIM)-counted
top_tb = $(if $(call top_counted,$(1)),$(TOP_COUNTED_BUILD),$(TOP_PLAIN_BUILD))/top/tb
top_cov_file = $(if $(call top_counted,$(1)),+verilator+coverage+file+$(COV_DIR)/run/top-$(1)/coverage.dat)

define top_build_rules
$(1)/top/tb: $(TOP_CPP) $(RTL_SOURCES) $(wildcard dv/common/*.h dv/top/*/*.h dv/model/*/*.h) \
  $(if $(2),$(COV_DEPS) $(COV_RUNTIME))
	@mkdir -p $(1)/top
	$(if $(2),@echo "bind qf_top qf_coverage_dump u_coverage_dump ();" > $(1)/top/coverage_bind.sv)
	$(TOP_VERILATE) $(VERILATE_FLAGS) $(if $(filter verilator,$(TOP_VERILATE)),$(VERILATOR_SPEED_FLAGS)) \
	  $(if $(2),$(COV_FLAGS) $(COV_RUNTIME_FLAGS)) -CFLAGS "-I$(abspath dv/top) -I$(abspath dv/model)" \
	  --top-module qf_top -f $(SIM_FLIST) $(if $(2),$(COV_DUMP) $(COV_POINTS) $(1)/top/coverage_bind.sv) \
	  $(abspath $(TOP_CPP)) --Mdir $(1)/top -o tb > $(1)/top/build.log 2>&1 || { tail -40 $(1)/top/build.log; exit 1; }
endef
$(eval $(call top_build_rules,$(TOP_PLAIN_BUILD),))
$(eval $(call top_build_rules,$(TOP_COUNTED_BUILD),counted))

.PHONY: build-top build-top-counted
build-top: $(TOP_PLAIN_BUILD)/top/tb
build-top-counted: $(TOP_COUNTED_BUILD)/top/tb

define top_rules
.PHONY: top-$(1)
top-$(1): $(call top_tb,$(1))
	@mkdir -p $(BUILD)/logs $(if $(call top_counted,$(1)),$(COV_DIR)/run/top-$(1))
	@echo "== top $(1)"
	@start=$$$$(date +%s); \
	  $(call top_tb,$(1)) +verilator+rand+reset+2 +verilator+seed+$(SEED) +test=$$(firstword $$(subst ., ,$(1))) $$($(1)_ARGS) \
	  $(call top_cov_file,$(1)) 2>&1 | tee $(BUILD)/logs/top-$(1).log; status=$$$${PIPESTATUS[0]}; \
	  echo "$$$$(($$$$(date +%s) - start)) top-$(1)" >> $(TEST_TIMES); test $$$$status -eq 0
endef
$(foreach t,$(TOP_TESTS) $(TARGET_TESTS) $(RELEASE_TOP_TESTS),$(eval $(call top_rules,$(t))))

test-top: $(addprefix top-,$(TOP_TESTS))

# Run every test once, then judge the suite from the closing lines of the logs. Unit tests and the
# top-level tests of COV_TOP_TESTS run with their coverage counters, so that the coverage step reads
# them instead of running the tests again. Both top-level builds start first, then the longest
# tests, in the order of their times on the build they use, down to about a minute and a half.
LONG_TOP_TESTS := monitor_edges cover_sources_together flow_overflow stamp_compare.minus0 stamp_compare.plus0 \
  monitor_stall selftest_real_abort selftest_abort \
  cover_one_profile flow_stopped flow_false_sync selftest_reset selftest_clean monitor_noise \
  combine_weak.minus combine_switch.many combine_step.weak combine_switch.one combine_switch.one_strong \
  combine_selftest
ALL_TEST_TARGETS := $(addprefix top-,$(filter $(TOP_TESTS),$(LONG_TOP_TESTS)) \
  $(filter-out $(LONG_TOP_TESTS),$(TOP_TESTS))) $(addprefix unit-,$(UNIT_TESTS))
test:
	@rm -rf $(BUILD)/logs $(COV_DIR)/run
	-@$(MAKE) -k -j$(JOBS) --output-sync=target --no-print-directory UNIT_COVERAGE=1 \
	  'COUNTED_TOP_TESTS=$(COV_TOP_TESTS)' $(TOP_COUNTED_BUILD)/top/tb $(TOP_PLAIN_BUILD)/top/tb $(ALL_TEST_TARGETS)
	@python3 dv/report_tests.py $(BUILD)/logs doc/known_issues.rst $(ALL_TEST_TARGETS); status=$$?; \
	  $(call longest_tests,$(TEST_TIMES)); exit $$status

# Run a list of tests side by side and judge them from their logs. Their old logs are removed
# first, so that a part that fails to build cannot pass on an earlier log.
define suite_rules
$(1):
	@mkdir -p $(BUILD)/logs
	@rm -f $(BUILD)/logs/$(2)-times.txt $(addprefix $(BUILD)/logs/,$(addsuffix .log,$(3)))
	-@$$(MAKE) -k -j$(JOBS) --output-sync=target --no-print-directory TEST_TIMES=$(BUILD)/logs/$(2)-times.txt \
	  $(3)
	@python3 dv/report_tests.py $(BUILD)/logs doc/known_issues.rst $(3); status=$$$$?; \
	  $(call longest_tests,$(BUILD)/logs/$(2)-times.txt); exit $$$$status
endef

# Longer parts of the per-landing tests, which run before a release instead
RELEASE_TARGETS := $(addprefix top-,$(RELEASE_TOP_TESTS)) $(addprefix unit-,$(RELEASE_UNIT_TESTS))
$(eval $(call suite_rules,release-tests,release,$(RELEASE_TARGETS)))

# Measure the stated targets, split into parallel parts, beside the release parts of the tests
TARGET_RUNS := $(RELEASE_TARGETS) $(addprefix top-,$(TARGET_TESTS))
$(eval $(call suite_rules,targets,target,$(TARGET_RUNS)))

# The per-landing checks, in this order, because the coverage report reads the counters of the
# test step
ci: lint elab
	@$(MAKE) --no-print-directory test
	@$(MAKE) --no-print-directory coverage-report mutants-ci formal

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
	slang --top qf_top -Werror -f $(SIM_FLIST)
	@echo "lint: 2 passed, 0 failed"

clean:
	rm -rf $(BUILD)
