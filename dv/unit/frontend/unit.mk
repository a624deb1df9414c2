UNIT_TESTS += frontend
frontend_TOP := tb_frontend_top
frontend_FLIST := dv/unit/frontend/frontend.f
frontend_CPP := dv/unit/frontend/tb_frontend.cpp
frontend_DEPS := $(wildcard dv/model/frontend*.h)
frontend_ARGS := +seed=1 +test=model
