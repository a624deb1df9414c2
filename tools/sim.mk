# Simulator selection for the test and coverage targets

SIM ?= poppy

ifeq ($(SIM),poppy)
SIM_VERILATE := poppy verilate
else
SIM_VERILATE := verilator
endif

COVERAGE_VERILATE := verilator

# Fail early when a tool the checks need is missing
.PHONY: tools-check
tools-check:
	@for tool in poppy gatesyn verilator slang; do \
	  command -v $$tool >/dev/null 2>&1 || { echo "tools-check: $$tool not found"; exit 1; }; \
	done
	@echo "tools-check: poppy $$(poppy --version 2>&1 | head -1 | tr -d '\n'), gatesyn $$(gatesyn --version 2>&1 | head -1)"
