UNIT_TESTS += dsm
dsm_TOP := tb_dsm_top
dsm_FLIST := dv/unit/dsm/dsm.f
dsm_CPP := dv/unit/dsm/tb_dsm.cpp
dsm_DEPS := dv/model/efm_model.h dv/model/frontend_model.h dv/model/passage_model.h dv/unit/dsm/tb_dsm_top.sv
dsm_ARGS := +seed=1 +cycles=1048576

# The injector around the modulator: offset ramp, abort hold, no channel enabled, request timing
UNIT_TESTS += dsm_injector
dsm_injector_TOP := tb_inj_top
dsm_injector_FLIST := dv/unit/dsm/inj.f
dsm_injector_CPP := dv/unit/dsm/tb_inj.cpp
dsm_injector_DEPS := dv/model/efm_model.h dv/model/tlm/qf_tlm_selftest.h dv/unit/dsm/tb_inj_top.sv
