UNIT_TESTS += passage
passage_TOP := tb_passage_top
passage_FLIST := dv/unit/passage/passage.f
passage_CPP := dv/unit/passage/tb_passage.cpp
passage_ARGS := +seed=1
passage_DEPS := dv/model/passage_model.h dv/unit/passage/tb_passage_top.sv
