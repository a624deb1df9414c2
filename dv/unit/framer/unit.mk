FRAMER_TESTS := framer framer_combining
UNIT_TESTS += $(FRAMER_TESTS)

$(foreach t,$(FRAMER_TESTS),$(eval $(t)_TOP := tb_framer_top))
$(foreach t,$(FRAMER_TESTS),$(eval $(t)_BIN := framer))
$(foreach t,$(FRAMER_TESTS),$(eval $(t)_FLIST := dv/unit/framer/framer.f))
$(foreach t,$(FRAMER_TESTS),$(eval $(t)_CPP := dv/unit/framer/tb_framer.cpp))
$(foreach t,$(FRAMER_TESTS),$(eval $(t)_DEPS := dv/model/framer_model.h))

framer_ARGS := +seed=1 +part=base
framer_combining_ARGS := +seed=1 +part=combining
