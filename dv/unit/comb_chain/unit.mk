UNIT_TESTS += comb_chain
comb_chain_TOP := tb_comb_chain_top
comb_chain_FLIST := dv/unit/comb_chain/comb_chain.f
comb_chain_CPP := dv/unit/comb_chain/tb_comb_chain.cpp
comb_chain_DEPS := $(wildcard dv/model/tlm/*.h) dv/unit/combiner/comb_bench.h
comb_chain_ARGS := +test=basic

# Every case runs on the one harness, named after its case
COMB_CHAIN_TESTS := noise carrier content coast drops timeout distance phase
UNIT_TESTS += $(addprefix comb_chain_,$(COMB_CHAIN_TESTS))
$(foreach t,$(COMB_CHAIN_TESTS),$(eval comb_chain_$(t)_BIN := comb_chain))
$(foreach t,$(COMB_CHAIN_TESTS),$(eval comb_chain_$(t)_TOP := tb_comb_chain_top))
$(foreach t,$(COMB_CHAIN_TESTS),$(eval comb_chain_$(t)_FLIST := dv/unit/comb_chain/comb_chain.f))
$(foreach t,$(COMB_CHAIN_TESTS),$(eval comb_chain_$(t)_CPP := dv/unit/comb_chain/tb_comb_chain.cpp))
$(foreach t,$(COMB_CHAIN_TESTS),$(eval comb_chain_$(t)_DEPS := $(wildcard dv/model/tlm/*.h) dv/unit/combiner/comb_bench.h))
$(foreach t,$(COMB_CHAIN_TESTS),$(eval comb_chain_$(t)_ARGS := +test=$(t)))

# The combiner's cover points bind into the chain harness too
comb_chain_COV_POINTS := dv/coverage/qf_cover_combiner.sv
