# Target measurements, split into parts that run in parallel

TARGET_PARTS_stamp := 0 1 2 3 4
TARGET_PARTS_stamp_exact := 0 1
TARGET_PARTS_loss := 0 1 2 3 4 5 6 7 8
TARGET_PARTS_acquisition := 0 1 2 3 4 5 6 7
TARGET_PARTS_centre := $(shell seq 0 24)

define target_parts
TARGET_TESTS += $(addprefix targets_$(1).,$(TARGET_PARTS_$(1)))
$(foreach k,$(TARGET_PARTS_$(1)),$(eval targets_$(1).$(k)_ARGS := +seed=$(SEED) +part=$(k)))
endef
$(foreach t,stamp stamp_exact loss acquisition centre,$(eval $(call target_parts,$(t))))


TOP_TESTS += harness_smoke
harness_smoke_ARGS := +seed=$(SEED)
