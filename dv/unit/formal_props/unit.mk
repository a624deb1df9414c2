FORMAL_PROPS := record_order record_stream vote_agree bank_hold
UNIT_TESTS += $(addprefix formal_props_,$(FORMAL_PROPS))

$(foreach p,$(FORMAL_PROPS),$(eval formal_props_$(p)_TOP := qf_fv_$(p)))
$(foreach p,$(FORMAL_PROPS),$(eval formal_props_$(p)_FLIST := dv/unit/formal_props/$(p).f))
$(foreach p,$(FORMAL_PROPS),$(eval formal_props_$(p)_CPP := dv/unit/formal_props/tb_$(p).cpp))
$(foreach p,$(FORMAL_PROPS),$(eval formal_props_$(p)_DEPS := formal/qf_fv_$(p).sv dv/unit/formal_props/record_drive.h \
  $(if $(filter record_%,$(p)),formal/qf_fv_host_records.sv)))
$(foreach p,$(FORMAL_PROPS),$(eval formal_props_$(p)_ARGS := +seed=1))
