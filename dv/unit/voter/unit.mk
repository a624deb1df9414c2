UNIT_TESTS += voter
voter_TOP := tb_voter_top
voter_FLIST := dv/unit/voter/voter.f
voter_CPP := dv/unit/voter/tb_voter.cpp
voter_ARGS := +seed=1
voter_DEPS := dv/model/voter_model.h dv/model/framer_model.h
voter_COV_POINTS := dv/coverage/qf_cover_voter.sv
