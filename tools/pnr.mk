# Layout through OpenROAD-flow-scripts with laypnr

LAYPNR ?= $(shell command -v laypnr)
EQCHECK ?= eqcheck
PNR_DIR = $(abspath $(BUILD)/pnr)
PNR_CONFIG := $(abspath syn/config.mk)
PNR_UNITS := host timebase frontend carrier timing combiner framer voter passage qf_passage_fusion selftest monitor glue

# Run the flow on the netlist of synth-unit
# The check runs under the same settings, so it reads the corners and results of the layout.
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
  WORK_HOME=$(PNR_DIR) DESIGN_NAME=$(UNIT_TOP) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(JOBS) \
  SYNTH_NETLIST_FILES=$(abspath $(SYNTH_DIR)/$(UNIT_TOP)/$(UNIT_TOP).v)

# Quote the libraries as one list for the job file
comma := ,
space := $(subst ,, )
EQ_LIBS = [$(subst $(space),$(comma)$(space),$(foreach lib,$(SYNTH_LIBS_SLOW),'$(lib)'))]

EQ_DIR = $(abspath $(BUILD)/eq/$(UNIT_TOP))
ROUTED_NETLIST = $(PNR_DIR)/results/asap7/$(UNIT_TOP)/base/6_final.v

.PHONY: pnr pnr-unit eqcheck-unit

# Lay out every unit, one after another
pnr:
	@failed=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || failed=$$((failed + 1)); \
	done; \
	echo "pnr: $$(( $(words $(PNR_UNITS)) - failed )) passed, $$failed failed"; test $$failed -eq 0

# Lay out one unit from its own synthesized netlist
pnr-unit: synth-unit
	@echo "== pnr: $(UNIT_TOP) with $(notdir $(LAYPNR)) $$($(LAYPNR) -version 2>&1 | head -1)"
	@mkdir -p $(PNR_DIR)
	$(PNR_FLOW) > $(PNR_DIR)/$(UNIT_TOP).log 2>&1 || { tail -40 $(PNR_DIR)/$(UNIT_TOP).log; exit 1; }
	@awk '/^Total +[0-9]+ +[0-9]+/ {last = "pnr: flow took " $$2 " s, peak " $$3 " MB"} END {print last}' $(PNR_DIR)/$(UNIT_TOP).log
	@$(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr_check.tcl) RUN_LOG_NAME_STEM=pnr_check 2>&1 \
	  | grep -E "^pnr:|ERROR|Error" ; test $${PIPESTATUS[0]} -eq 0
	@$(MAKE) --no-print-directory eqcheck-unit UNIT=$(UNIT)

# Prove the routed netlist equal to the RTL
# The reference comes from the synthesis run, so both read the same sources.
# eqcheck refuses inputs in its working folder, so they go one folder below.
# Mode replace is the one-way claim that gatesyn's reference is written for. Storage without a
# reset (queues, delay lines, flop RAMs) powers up unknown in the RTL, while synthesis drops its
# constant bits, so the two-way claim of mode reset cannot hold there.
# An x that the reference reports (an unmatched case or an index out of range) may take any
# value in the netlist, as synthesis reads it.
EQ_X_KINDS := x|z|undriven|full_case|parallel_case

# The glue clears its own flops from its reset synchronizer, a register that the control rule
# cannot pair under free registers. Its job drops the rule and requires plain controls instead,
# so every clear must still come from one input or synchronizer through buffers alone.
EQ_OWN_RESET_TOPS := qf_glue

eqcheck-unit:
	@echo "== eqcheck: routed $(UNIT_TOP) against its RTL"
	@test -s $(ROUTED_NETLIST) || { echo "eqcheck: no routed netlist $(ROUTED_NETLIST)"; exit 1; }
	@rm -rf $(EQ_DIR)
	@mkdir -p $(EQ_DIR)/in
	@test -s $(SYNTH_DIR)/$(UNIT_TOP)/ref.findings || { echo "eqcheck: no reference findings"; exit 1; }
	@cp $(SYNTH_DIR)/$(UNIT_TOP)/ref.v $(SYNTH_DIR)/$(UNIT_TOP)/ref.v.boxes $(EQ_DIR)/in/
	@grep -E "^($(EQ_X_KINDS)|latch|stop) " $(SYNTH_DIR)/$(UNIT_TOP)/ref.findings \
	  | sed 's/^/eqcheck: reference finding: /' || true
	@cp $(ROUTED_NETLIST) $(EQ_DIR)/in/routed.v
	@cp -r $(SYNTH_DIR)/$(UNIT_TOP)/stages $(EQ_DIR)/in/stages
	@golden_x=free; grep -qE "^($(EQ_X_KINDS)) " $(SYNTH_DIR)/$(UNIT_TOP)/ref.findings && golden_x=dont_care; \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(UNIT_TOP)'"; \
	  echo "verilog_design2_top: '$(UNIT_TOP)'"; \
	  echo "liberty_files: $(EQ_LIBS)"; \
	  echo "mode: replace"; \
	  echo "reset: {rst_ni: 0}"; \
	  echo "reset_cycles: 2"; \
	  echo "golden_x: $$golden_x"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: 'report.json'"; \
	  echo "budget_wall_s: 1800"; \
	  if [ -n "$(filter $(UNIT_TOP),$(EQ_OWN_RESET_TOPS))" ]; then \
	    echo "control_rule: off"; echo "controls: plain"; fi; } > $(EQ_DIR)/job.yaml
	@cd $(EQ_DIR) && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; status=$$?; \
	  grep -o "Verdict: .*" $(EQ_DIR)/eqcheck.log | sed 's/^/eqcheck: /'; \
	  if [ $$status -eq 0 ]; then echo "eqcheck: 1 passed, 0 failed"; \
	  else echo "eqcheck: exit $$status, see $(EQ_DIR)/eqcheck.log"; echo "eqcheck: 0 passed, 1 failed"; exit 1; fi

# Time the border paths of the assembled units
# qf_top is synthesized with every unit as a black box, so its netlist holds only the wiring, and
# the routed netlist and parasitics of each unit are read beneath it. PNR_TOP_FROM names the build
# folder whose layouts are read.
PNR_TOP_FROM ?= $(BUILD)
PNR_TOP_DIR = $(abspath $(BUILD)/pnr-top)
PNR_TOP_MODULES = $(foreach unit,$(PNR_UNITS),$(or $(UNIT_TOP_$(unit)),$(unit)))
pnr_top_libs = $(foreach kind,AO_RVT_$(1)_nldm_211120.lib.gz INVBUF_RVT_$(1)_nldm_220122.lib.gz \
  OA_RVT_$(1)_nldm_211120.lib.gz SEQ_RVT_$(1)_nldm_220123.lib SIMPLE_RVT_$(1)_nldm_211120.lib.gz,$(ASAP7_LIB)/asap7sc7p5t_$(kind)) \
  $(ASAP7_LIB)/fakeregfile_128x64.lib $(ASAP7_LIB)/fakeram7_256x32.lib

.PHONY: pnr-top

pnr-top:
	@echo "== pnr-top: qf_top from the routed units of $(PNR_TOP_FROM)"
	@mkdir -p $(PNR_TOP_DIR)
	@$(GATESYN) --top qf_top $(addprefix --lib ,$(SYNTH_LIBS_SLOW)) $(addprefix --blackbox ,$(PNR_TOP_MODULES)) \
	  --threads $(JOBS) -o $(PNR_TOP_DIR)/qf_top.v -f $(RTL_FLIST) > $(PNR_TOP_DIR)/synth.log 2>&1 \
	  || { tail -20 $(PNR_TOP_DIR)/synth.log; echo "pnr-top: 0 passed, 1 failed"; exit 1; }
	@$(GATESYN) ref --top qf_top $(addprefix --lib ,$(SYNTH_LIBS_SLOW)) $(addprefix --blackbox ,$(PNR_TOP_MODULES)) \
	  -o $(PNR_TOP_DIR)/ref.v -f $(RTL_FLIST) > $(PNR_TOP_DIR)/ref.log 2>&1 \
	  || { tail -20 $(PNR_TOP_DIR)/ref.log; echo "pnr-top: 0 passed, 1 failed"; exit 1; }
	@PNR_TOP_NETLIST=$(PNR_TOP_DIR)/qf_top.v PNR_TOP_BOXES=$(PNR_TOP_DIR)/ref.v.boxes \
	  PNR_TOP_RESULTS=$(abspath $(PNR_TOP_FROM)/pnr/results/asap7) PNR_TOP_UNITS="$(PNR_TOP_MODULES)" \
	  PNR_TOP_SDC=$(abspath $(SYNTH_SDC)) PNR_TOP_REPORTS=$(PNR_TOP_DIR)/reports \
	  PNR_TOP_WC_LIBS="$(call pnr_top_libs,SS)" PNR_TOP_BC_LIBS="$(call pnr_top_libs,FF)" \
	  $(LAYPNR) -exit -no_init -no_splash -threads $(JOBS) -log $(PNR_TOP_DIR)/timing.log \
	  $(abspath syn/top_timing.tcl) > $(PNR_TOP_DIR)/timing.out 2>&1; status=$$?; \
	  grep -E "^pnr-top:|ERROR|^Error" $(PNR_TOP_DIR)/timing.out; \
	  grep -qE "^pnr-top: [0-9]+ passed, [0-9]+ failed" $(PNR_TOP_DIR)/timing.out \
	    || echo "pnr-top: 0 passed, 1 failed"; \
	  test $$status -eq 0
