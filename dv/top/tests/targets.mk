# Target measurements, split into parts that run in parallel

TARGET_PARTS_stamp := 0 1 2 3 4
TARGET_PARTS_stamp_exact := 0 1
TARGET_PARTS_stamp_winding := 0 1 2 3 4
TARGET_PARTS_stamp_winding_exact := 0 1
TARGET_PARTS_stamp_winding_masked := 0 1 2 3 4
TARGET_PARTS_slip := 0 1 2 3 4
TARGET_PARTS_loss := 0 1 2 3 4 5 6 7 8
TARGET_PARTS_acquisition := 0 1 2 3 4 5 6 7
TARGET_PARTS_centre := $(shell seq 0 24)
TARGET_NAMES := stamp stamp_exact stamp_winding stamp_winding_exact stamp_winding_masked slip loss acquisition \
  centre

define target_parts
TARGET_TESTS += $(addprefix targets_$(1).,$(TARGET_PARTS_$(1)))
$(foreach k,$(TARGET_PARTS_$(1)),$(eval targets_$(1).$(k)_ARGS := +seed=$(SEED) +part=$(k)))
endef
$(foreach t,$(TARGET_NAMES),$(eval $(call target_parts,$(t))))

# Totals over the parts from their logs; a missing part or sum line fails the total
.PHONY: targets-total
targets-total:
	@python3 dv/top/tests/targets_total.py $(BUILD)/logs $(foreach t,$(TARGET_NAMES),$(t):$(words $(TARGET_PARTS_$(t))))

TOP_TESTS += harness_smoke
harness_smoke_ARGS := +seed=$(SEED)

# Longer runs of the weak-channel stamp scene, eight passages for each channel at each offset
STAMP_TRUTH_WEAK_PARTS := 0 1 2 3 4 5
TARGET_TESTS += $(addprefix stamp_truth_weak.long,$(STAMP_TRUTH_WEAK_PARTS))
$(foreach k,$(STAMP_TRUTH_WEAK_PARTS),$(eval stamp_truth_weak.long$(k)_ARGS := +seed=$(SEED) +part=$(k) +passages=8))

# Longer runs of the 12 dB stamp scenes
TARGET_TESTS += stamp_truth.long_plus stamp_truth.long_minus stamp_truth_masked.long
stamp_truth.long_plus_ARGS := +seed=$(SEED) +offset_hz=5000 +telegrams=20
stamp_truth.long_minus_ARGS := +seed=$(SEED) +offset_hz=-5000 +telegrams=20
stamp_truth_masked.long_ARGS := +seed=$(SEED) +offset_hz=-5000 +disabled=1 +telegrams=20
