UNIT_TESTS += record_path
record_path_TOP := tb_record_path_top
record_path_FLIST := dv/unit/record_path/record_path.f
record_path_CPP := dv/unit/record_path/tb_record_path.cpp
record_path_DEPS := dv/model/host_record_model.h sw/qf_regs.h
record_path_VFLAGS := -CFLAGS -I$(abspath sw)
record_path_ARGS := +seed=1
record_path_COV_POINTS := dv/coverage/qf_cover_record.sv
