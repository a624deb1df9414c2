UNIT_TESTS += framer
framer_TOP := tb_framer_top
framer_FLIST := dv/unit/framer/framer.f
framer_CPP := dv/unit/framer/tb_framer.cpp
framer_ARGS := +seed=1
framer_DEPS := dv/model/framer_model.h
