# Line and branch coverage of the unit and top-level tests

COV_DIR := $(BUILD)/coverage
COV_FLAGS := --coverage-line --coverage-user
COV_DUMP := dv/coverage/qf_coverage_dump.sv $(abspath dv/coverage/coverage_dump.cpp)
COV_EXCLUDE := dv/coverage/exclusions.txt
COV_RECORD_POINTS := dv/coverage/qf_cover_record.sv
COV_POINTS := dv/coverage/qf_cover_points.sv $(COV_RECORD_POINTS)
COV_DEPS := dv/coverage/qf_coverage_dump.sv dv/coverage/coverage_dump.cpp $(COV_POINTS)

# The test plan cover points bind into every build whose top is the receiver. A unit names the
# files of its own in NAME_COV_POINTS, such as the record builder's points for the record path.
cov_points = $(if $(filter qf_top,$(1)),$(COV_POINTS))

# Build each unit harness once with counters, with the dump module bound into its top
define cov_bin_rules
$(COV_DIR)/unit/$(1)/tb: $$($(2)_CPP) $$($(2)_FLIST) $(RTL_SOURCES) $(wildcard dv/common/*.h) $$($(2)_DEPS) \
  dv/coverage/qf_coverage_dump.sv dv/coverage/coverage_dump.cpp $$(call cov_points,$$($(2)_TOP)) $$($(2)_COV_POINTS)
	@mkdir -p $(COV_DIR)/unit/$(1)
	@echo "bind $$($(2)_TOP) qf_coverage_dump u_coverage_dump ();" > $(COV_DIR)/unit/$(1)/coverage_bind.sv
	@echo "== coverage build unit $(1)"
	@$(COVERAGE_VERILATE) $(VERILATE_FLAGS) $(COV_FLAGS) $$($(2)_VFLAGS) --top-module $$($(2)_TOP) -f $$($(2)_FLIST) \
	  $(COV_DUMP) $$(call cov_points,$$($(2)_TOP)) $$($(2)_COV_POINTS) $(COV_DIR)/unit/$(1)/coverage_bind.sv $$(abspath $$($(2)_CPP)) \
	  --Mdir $(COV_DIR)/unit/$(1) -o tb \
	  > $(COV_DIR)/unit/$(1)/build.log 2>&1 || { tail -40 $(COV_DIR)/unit/$(1)/build.log; exit 1; }
endef
$(foreach b,$(UNIT_BINS),$(eval $(call cov_bin_rules,$(b),$(call bin_owner,$(b)))))

# Run each unit test on its counted harness
define cov_unit_rules
.PHONY: cov-unit-$(1)
cov-unit-$(1): $(COV_DIR)/unit/$(call unit_bin,$(1))/tb
	@mkdir -p $(COV_DIR)/run/unit-$(1) $(COV_DIR)/logs
	@rm -f $(COV_DIR)/run/unit-$(1)/coverage.dat
	@echo "== coverage run unit $(1)"
	@$(COV_DIR)/unit/$(call unit_bin,$(1))/tb +verilator+rand+reset+2 +verilator+seed+$(SEED) $$($(1)_ARGS) \
	  +verilator+coverage+file+$(COV_DIR)/run/unit-$(1)/coverage.dat > $(COV_DIR)/logs/unit-$(1).log 2>&1; \
	  status=$$$$?; tail -1 $(COV_DIR)/logs/unit-$(1).log; exit $$$$status
endef
$(foreach u,$(UNIT_TESTS),$(eval $(call cov_unit_rules,$(u))))

COV_RUNS := $(addprefix unit-,$(UNIT_TESTS)) $(addprefix top-,$(TOP_TESTS))

# Run the unit tests again with counters, because the top-level tests counted theirs in make test
.PHONY: coverage coverage-units coverage-report
coverage-units:
	@rm -rf $(COV_DIR)/run/unit-* $(COV_DIR)/logs
	-@$(MAKE) -k -j$(JOBS) --output-sync=target --no-print-directory $(addprefix cov-unit-,$(UNIT_TESTS))

# Merge every run, unit and top level; a run without counters fails the report
coverage-report:
	@mkdir -p $(BUILD)/logs
	@python3 dv/coverage/coverage_report.py --runs $(COV_DIR)/run --logs $(COV_DIR)/logs --logs $(BUILD)/logs \
	  --exclude $(COV_EXCLUDE) $(addprefix --points ,$(COV_POINTS)) --merged $(COV_DIR)/merged.dat --minimum 90 $(COV_RUNS) \
	  2>&1 | tee $(BUILD)/logs/coverage.log; test $${PIPESTATUS[0]} -eq 0

# The whole measurement from scratch
coverage:
	@$(MAKE) --no-print-directory test TEST_EXTRA="$(addprefix cov-unit-,$(UNIT_TESTS))"
	@$(MAKE) --no-print-directory coverage-report
