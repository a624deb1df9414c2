# Line and branch coverage of the unit and top-level tests

COV_DIR := $(BUILD)/coverage
COV_FLAGS := --coverage-line --coverage-user
COV_DUMP := dv/coverage/qf_coverage_dump.sv $(abspath dv/coverage/coverage_dump.cpp)
COV_EXCLUDE := dv/coverage/exclusions.txt
COV_POINTS := dv/coverage/qf_cover_points.sv

# The test plan cover points bind into every build whose top is the receiver
cov_points = $(if $(filter qf_top,$(1)),$(COV_POINTS))

# Bind the dump module into each testbench top
define cov_unit_rules
$(COV_DIR)/unit/$(1)/tb: $$($(1)_CPP) $$($(1)_FLIST) $(RTL_SOURCES) $(wildcard dv/common/*.h) $$($(1)_DEPS) \
  dv/coverage/qf_coverage_dump.sv dv/coverage/coverage_dump.cpp $$(call cov_points,$$($(1)_TOP))
	@mkdir -p $(COV_DIR)/unit/$(1)
	@echo "bind $$($(1)_TOP) qf_coverage_dump u_coverage_dump ();" > $(COV_DIR)/unit/$(1)/coverage_bind.sv
	@echo "== coverage build unit $(1)"
	@$(COVERAGE_VERILATE) $(VERILATE_FLAGS) $(COV_FLAGS) $$($(1)_VFLAGS) --top-module $$($(1)_TOP) -f $$($(1)_FLIST) \
	  $(COV_DUMP) $$(call cov_points,$$($(1)_TOP)) $(COV_DIR)/unit/$(1)/coverage_bind.sv $$(abspath $$($(1)_CPP)) \
	  --Mdir $(COV_DIR)/unit/$(1) -o tb \
	  > $(COV_DIR)/unit/$(1)/build.log 2>&1 || { tail -40 $(COV_DIR)/unit/$(1)/build.log; exit 1; }

.PHONY: cov-unit-$(1)
cov-unit-$(1): $(COV_DIR)/unit/$(1)/tb
	@mkdir -p $(COV_DIR)/run/unit-$(1) $(COV_DIR)/logs
	@rm -f $(COV_DIR)/run/unit-$(1)/coverage.dat
	@echo "== coverage run unit $(1)"
	@$(COV_DIR)/unit/$(1)/tb +verilator+rand+reset+2 +verilator+seed+$(SEED) $$($(1)_ARGS) \
	  +verilator+coverage+file+$(COV_DIR)/run/unit-$(1)/coverage.dat > $(COV_DIR)/logs/unit-$(1).log 2>&1; \
	  status=$$$$?; tail -1 $(COV_DIR)/logs/unit-$(1).log; exit $$$$status
endef
$(foreach u,$(UNIT_TESTS),$(eval $(call cov_unit_rules,$(u))))

$(COV_DIR)/top/tb: $(TOP_CPP) $(RTL_SOURCES) $(wildcard dv/common/*.h dv/top/*/*.h dv/model/*/*.h) \
  dv/coverage/qf_coverage_dump.sv dv/coverage/coverage_dump.cpp $(COV_POINTS)
	@mkdir -p $(COV_DIR)/top
	@echo "bind qf_top qf_coverage_dump u_coverage_dump ();" > $(COV_DIR)/top/coverage_bind.sv
	@echo "== coverage build top"
	@$(COVERAGE_VERILATE) $(VERILATE_FLAGS) $(COV_FLAGS) -CFLAGS "-I$(abspath dv/top) -I$(abspath dv/model)" \
	  --top-module qf_top -f $(SIM_FLIST) $(COV_DUMP) $(COV_POINTS) $(COV_DIR)/top/coverage_bind.sv $(abspath $(TOP_CPP)) \
	  --Mdir $(COV_DIR)/top -o tb > $(COV_DIR)/top/build.log 2>&1 || { tail -40 $(COV_DIR)/top/build.log; exit 1; }

# Run from the repository root, because some tests read project files by relative path
define cov_top_rules
.PHONY: cov-top-$(1)
cov-top-$(1): $(COV_DIR)/top/tb
	@mkdir -p $(COV_DIR)/run/top-$(1) $(COV_DIR)/logs
	@rm -f $(COV_DIR)/run/top-$(1)/coverage.dat
	@echo "== coverage run top $(1)"
	@$(COV_DIR)/top/tb +verilator+rand+reset+2 +verilator+seed+$(SEED) +test=$$(firstword $$(subst ., ,$(1))) \
	  $$($(1)_ARGS) +verilator+coverage+file+$(COV_DIR)/run/top-$(1)/coverage.dat > $(COV_DIR)/logs/top-$(1).log 2>&1; \
	  status=$$$$?; tail -1 $(COV_DIR)/logs/top-$(1).log; exit $$$$status
endef
$(foreach t,$(TOP_TESTS),$(eval $(call cov_top_rules,$(t))))

COV_RUNS := $(addprefix unit-,$(UNIT_TESTS)) $(addprefix top-,$(TOP_TESTS))

# A failing test still counts its coverage, the report lists it
.PHONY: coverage
coverage:
	@rm -rf $(COV_DIR)/run $(COV_DIR)/logs
	-@$(MAKE) -k -j$(JOBS) --output-sync=target --no-print-directory $(addprefix cov-,$(COV_RUNS))
	@mkdir -p $(BUILD)/logs
	@python3 dv/coverage/coverage_report.py --runs $(COV_DIR)/run --logs $(COV_DIR)/logs \
	  --exclude $(COV_EXCLUDE) --points $(COV_POINTS) --merged $(COV_DIR)/merged.dat --minimum 90 $(COV_RUNS) \
	  2>&1 | tee $(BUILD)/logs/coverage.log; test $${PIPESTATUS[0]} -eq 0
