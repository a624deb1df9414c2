# Synthesis, elaboration checks and layout through the team's tools

GATESYN ?= gatesyn
MACRO_MODEL := rtl/common/sim/fakeregfile_128x64.sv
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS_SLOW := $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/fakeregfile_128x64.lib

.PHONY: elab synth

# Refuse latches, loops and undriven or multiply driven nets
elab:
	@echo "== elab: whole design, chip rules"
	$(GATESYN) lint --top qf_top --rules chip --no-latches --ours $(MACRO_MODEL) \
	  --blackbox fakeregfile_128x64 -f $(RTL_FLIST)
	@echo "elab: 1 passed, 0 failed"

# Synthesize the full design at the slow corner
synth:
	@mkdir -p $(BUILD)/syn
	$(GATESYN) --top qf_top $(addprefix --lib ,$(SYNTH_LIBS_SLOW)) --sdc syn/constraints.sdc \
	  --threads $(JOBS) --same-polarity -o $(BUILD)/syn/qf_top.v -f $(RTL_FLIST) \
	  > $(BUILD)/syn/synth.log 2>&1 || { tail -40 $(BUILD)/syn/synth.log; exit 1; }
	@grep -i -E "slack|cells|area" $(BUILD)/syn/synth.log | tail -20
