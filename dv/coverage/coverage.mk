# Line and branch coverage of the unit and top-level tests

COV_DIR := $(BUILD)/coverage
COV_FLAGS := --coverage-line --coverage-user
COV_DUMP := dv/coverage/qf_coverage_dump.sv $(abspath dv/coverage/coverage_dump.cpp)
COV_EXCLUDE := dv/coverage/exclusions.txt
COV_RECORD_POINTS := dv/coverage/qf_cover_record.sv
COV_COMBINER_POINTS := dv/coverage/qf_cover_combiner.sv
COV_VOTER_POINTS := dv/coverage/qf_cover_voter.sv
COV_POINTS := dv/coverage/qf_cover_points.sv $(COV_RECORD_POINTS) $(COV_COMBINER_POINTS) $(COV_VOTER_POINTS)
COV_DEPS := dv/coverage/qf_coverage_dump.sv dv/coverage/coverage_dump.cpp $(COV_POINTS)

# The test plan cover points bind into every build whose top is the receiver. A unit names the
# files of its own in NAME_COV_POINTS, such as the record builder's points for the record path.
cov_points = $(if $(filter qf_top,$(1)),$(COV_POINTS))

# Build Verilator's runtime library once for every counted harness, because it takes most of
# the compile time of a small harness. Each harness links this copy instead of compiling its own.
COV_RUNTIME := $(COV_DIR)/runtime/libverilated.a
COV_RUNTIME_FLAGS = -MAKEFLAGS "VM_GLOBAL_FAST= VM_GLOBAL_SLOW=" -LDFLAGS $(abspath $(COV_RUNTIME))

$(COV_RUNTIME): dv/coverage/qf_coverage_dump.sv
	@mkdir -p $(COV_DIR)/runtime
	@echo "== coverage build runtime"
	@$(COVERAGE_VERILATE) $(filter-out --exe,$(VERILATE_FLAGS)) $(VERILATOR_SPEED_FLAGS) $(COV_FLAGS) --top-module qf_coverage_dump \
	  dv/coverage/qf_coverage_dump.sv --Mdir $(COV_DIR)/runtime > $(COV_DIR)/runtime/build.log 2>&1 \
	  || { tail -40 $(COV_DIR)/runtime/build.log; exit 1; }

# Build each unit harness once with counters, with the dump module bound into its top
define cov_bin_rules
$(COV_DIR)/unit/$(1)/tb: $$($(2)_CPP) $$($(2)_FLIST) $(RTL_SOURCES) $(wildcard dv/common/*.h) $$($(2)_DEPS) \
  dv/coverage/qf_coverage_dump.sv dv/coverage/coverage_dump.cpp $$(call cov_points,$$($(2)_TOP)) $$($(2)_COV_POINTS) \
  $(COV_RUNTIME)
	@mkdir -p $(COV_DIR)/unit/$(1)
	@echo "bind $$($(2)_TOP) qf_coverage_dump u_coverage_dump ();" > $(COV_DIR)/unit/$(1)/coverage_bind.sv
	@echo "== coverage build unit $(1)"
	@$(COVERAGE_VERILATE) $(VERILATE_FLAGS) $(VERILATOR_SPEED_FLAGS) $(COV_FLAGS) $(COV_RUNTIME_FLAGS) $$($(2)_VFLAGS) \
	  --top-module $$($(2)_TOP) -f $$($(2)_FLIST) \
	  $(COV_DUMP) $$(call cov_points,$$($(2)_TOP)) $$($(2)_COV_POINTS) $(COV_DIR)/unit/$(1)/coverage_bind.sv \
	  $$(abspath $$($(2)_CPP)) \
	  --Mdir $(COV_DIR)/unit/$(1) -o tb \
	  > $(COV_DIR)/unit/$(1)/build.log 2>&1 || { tail -40 $(COV_DIR)/unit/$(1)/build.log; exit 1; }
endef
$(foreach b,$(UNIT_BINS),$(eval $(call cov_bin_rules,$(b),$(call bin_owner,$(b)))))

# Top-level tests that count coverage in make test. The counters make a top-level run about 60%
# slower, so only this set runs with them and every other top-level test runs on the plain build.
# Together with the unit tests it hits every cover point and leaves line and branch coverage within
# a fraction of a point of the whole suite. Revise it when a test or a cover point is added.
COV_TOP_TESTS := cover_irq_clear cover_one_profile cover_outlier.delay cover_sources_together cover_stuck_bit \
  flow_false_sync flow_faults.4 flow_overflow flow_pps.jump flow_pps.missing flow_stopped regs_access regs_shadow \
  selftest_interval selftest_offset.plus selftest_passage_wait selftest_request_during stamp_truth_ramp.minus \
  stamp_truth_weak.minus1

COV_RUNS := $(addprefix unit-,$(UNIT_TESTS)) $(addprefix top-,$(COV_TOP_TESTS))

.PHONY: coverage coverage-report

# Merge the counted runs, unit and top level. A run without counters fails the report.
coverage-report:
	@mkdir -p $(BUILD)/logs
	@python3 dv/coverage/coverage_report.py --runs $(COV_DIR)/run --logs $(BUILD)/logs \
	  --exclude $(COV_EXCLUDE) $(addprefix --points ,$(COV_POINTS)) --merged $(COV_DIR)/merged.dat --minimum 90 $(COV_RUNS) \
	  2>&1 | tee $(BUILD)/logs/coverage.log; test $${PIPESTATUS[0]} -eq 0

# The whole measurement from scratch
coverage:
	@$(MAKE) --no-print-directory test
	@$(MAKE) --no-print-directory coverage-report
