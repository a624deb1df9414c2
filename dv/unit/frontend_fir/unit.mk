UNIT_TESTS += frontend_fir
frontend_fir_TOP := tb_frontend_top
frontend_fir_FLIST := dv/unit/frontend/frontend.f
frontend_fir_CPP := dv/unit/frontend/tb_frontend.cpp
frontend_fir_DEPS := $(wildcard dv/model/frontend*.h)
frontend_fir_ARGS := +seed=1 +test=fir
frontend_fir_BIN := frontend
