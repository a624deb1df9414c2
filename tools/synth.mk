# Elaboration checks and synthesis through the team's tools

GATESYN ?= gatesyn
MACRO_MODELS := rtl/common/sim/fakeregfile_128x64.sv rtl/common/sim/fakeram7_256x32.sv
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS_SLOW := $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/fakeregfile_128x64.lib \
  $(ASAP7_LIB)/fakeram7_256x32.lib

# Keep to the cells that the layout platform allows
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_SDC := syn/constraints.sdc
SYNTH_DIR = $(BUILD)/syn

include syn/units.mk

.PHONY: elab synth synth-unit

# Refuse latches, loops and undriven or multiply driven nets
elab:
	@echo "== elab: whole design, chip rules"
	$(GATESYN) lint --top qf_top --rules chip --no-latches $(addprefix --ours ,$(MACRO_MODELS)) \
	  --blackbox fakeregfile_128x64 --blackbox fakeram7_256x32 -f $(RTL_FLIST)
	@echo "elab: 1 passed, 0 failed"

# Run one synthesis and judge its summary
# $(1) top, $(2) file lists
define synth_run
	@echo "== synth: $(1) at the slow corner (RVT, SS)"
	@mkdir -p $(SYNTH_DIR)/$(1)
	@SYNTH_TOP=$(1) SYNTH_OUT=$(SYNTH_DIR)/$(1) SYNTH_SDC=$(SYNTH_SDC) SYNTH_LIBS="$(SYNTH_LIBS_SLOW)" \
	  SYNTH_FLISTS="$(2)" SYNTH_THREADS=$(JOBS) SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	  SDC_DATA_PINS_ONLY=1 DESIGN_NAME=$(1) \
	  $(GATESYN) tools/synth.tcl > $(SYNTH_DIR)/$(1)/synth.log 2>&1 \
	  || { tail -40 $(SYNTH_DIR)/$(1)/synth.log; echo "synth: $(1) did not finish"; exit 1; }
	@grep -E "^(Warning|ERROR)" $(SYNTH_DIR)/$(1)/synth.log | grep -v "SV-003/cell-text" | head -20 || true
	@bash tools/synth_summary.sh $(SYNTH_DIR)/$(1)
endef

# Synthesize the full design
synth:
	$(call synth_run,qf_top,$(RTL_FLIST))

# Synthesize one unit, named by its folder or its top module
synth-unit:
	@test -n "$(UNIT_TOP)" && test -n "$(UNIT_DIR)" \
	  || { echo "synth-unit: UNIT=$(UNIT) names no unit folder or module"; exit 1; }
	$(call synth_run,$(UNIT_TOP),$(UNIT_FLISTS))
