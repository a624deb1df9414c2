UNIT_TESTS += combiner
combiner_TOP := tb_combiner_top
combiner_FLIST := dv/unit/combiner/combiner.f
combiner_CPP := dv/unit/combiner/tb_combiner.cpp
combiner_DEPS := $(wildcard dv/model/tlm/*.h) dv/unit/combiner/comb_bench.h
combiner_ARGS := +test=basic

# Every case runs on the one harness, named after its case
COMBINER_TESTS := causes slip polarity scale content weight reset depth1 random
UNIT_TESTS += $(addprefix combiner_,$(COMBINER_TESTS))
$(foreach t,$(COMBINER_TESTS),$(eval combiner_$(t)_BIN := combiner))
$(foreach t,$(COMBINER_TESTS),$(eval combiner_$(t)_TOP := tb_combiner_top))
$(foreach t,$(COMBINER_TESTS),$(eval combiner_$(t)_FLIST := dv/unit/combiner/combiner.f))
$(foreach t,$(COMBINER_TESTS),$(eval combiner_$(t)_CPP := dv/unit/combiner/tb_combiner.cpp))
$(foreach t,$(COMBINER_TESTS),$(eval combiner_$(t)_DEPS := $(wildcard dv/model/tlm/*.h) dv/unit/combiner/comb_bench.h))
$(foreach t,$(COMBINER_TESTS),$(eval combiner_$(t)_ARGS := +test=$(t)))
combiner_random_ARGS := +test=random +seeds=8

# The combiner's cover points bind into its own harness
combiner_COV_POINTS := dv/coverage/qf_cover_combiner.sv
