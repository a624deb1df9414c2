UNIT_TESTS += frontend_fault
frontend_fault_TOP := tb_frontend_top
frontend_fault_FLIST := dv/unit/frontend/frontend.f
frontend_fault_CPP := dv/unit/frontend/tb_frontend.cpp
frontend_fault_DEPS := $(wildcard dv/model/frontend*.h)
frontend_fault_ARGS := +seed=1 +test=fault
frontend_fault_BIN := frontend
