# Formal proofs
FORMAL_PROOFS := $(sort $(wildcard formal/*.sby))
FORMAL_TIMEOUT ?= 600

.PHONY: formal
formal:
	@mkdir -p $(BUILD)/formal $(BUILD)/logs
	@python3 formal/run_proofs.py --build $(BUILD)/formal --timeout $(FORMAL_TIMEOUT) --jobs $(JOBS) $(FORMAL_PROOFS) \
	  2>&1 | tee $(BUILD)/logs/formal.log; test $${PIPESTATUS[0]} -eq 0
