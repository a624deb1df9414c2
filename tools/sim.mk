# Simulator selection for the test and coverage targets

SIM ?= poppy

ifeq ($(SIM),poppy)
SIM_VERILATE := poppy verilate
else
SIM_VERILATE := verilator
endif

COVERAGE_VERILATE := verilator
