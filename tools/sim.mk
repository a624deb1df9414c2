# Simulator selection for the test and coverage targets

SIM ?= poppy

ifeq ($(SIM),poppy)
SIM_VERILATE := poppy verilate
else
SIM_VERILATE := verilator
endif

# The top-level tests and target runs use Verilator. The team simulator was measured at about
# 13,000 cycles per second on the full top level against Verilator's 150,000, which puts the
# top-level suite outside the CI time.
TOP_SIM ?= verilator

ifeq ($(TOP_SIM),poppy)
TOP_VERILATE := poppy verilate
else
TOP_VERILATE := verilator
endif

# Poppy counts no line or branch coverage, so the counted runs of make test use Verilator
COVERAGE_VERILATE := verilator

# Fail early when a tool the checks need is missing
.PHONY: tools-check
tools-check:
	@for tool in poppy gatesyn verilator slang; do \
	  command -v $$tool >/dev/null 2>&1 || { echo "tools-check: $$tool not found"; exit 1; }; \
	done
	@echo "tools-check: poppy $$(poppy --version 2>&1 | head -1 | tr -d '\n'), gatesyn $$(gatesyn --version 2>&1 | head -1)"
