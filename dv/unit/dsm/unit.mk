UNIT_TESTS += dsm
dsm_TOP := tb_dsm_top
dsm_FLIST := dv/unit/dsm/dsm.f
dsm_CPP := dv/unit/dsm/tb_dsm.cpp
dsm_DEPS := dv/model/efm_model.h
dsm_ARGS := +seed=1 +cycles=1048576
