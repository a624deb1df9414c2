# Unit tops for synthesis and layout by unit

UNIT_TOP_frontend := qf_chan_frontend
UNIT_TOP_carrier := qf_carrier_recovery
UNIT_TOP_timing := qf_symbol_timing
UNIT_TOP_framer := qf_framer
UNIT_TOP_voter := qf_voter
UNIT_TOP_passage := qf_passage_chan
UNIT_TOP_timebase := qf_timebase
UNIT_TOP_host := qf_host_if
UNIT_TOP_selftest := qf_selftest_injector
UNIT_TOP_monitor := qf_safety_monitor
UNIT_TOP_combiner := qf_combiner
UNIT_TOP_glue := qf_glue

# Take UNIT as a folder under rtl/ or as a module name
# The glue sits in the top folder and takes the compensation from the time base folder.
UNIT ?=
ifneq ($(UNIT),)
ifneq ($(filter $(UNIT),glue $(UNIT_TOP_glue)),)
UNIT_DIR := top
UNIT_TOP := $(UNIT_TOP_glue)
UNIT_FLISTS := rtl/common/common.f rtl/timebase/timebase.f rtl/top/top.f
else ifneq ($(wildcard rtl/$(UNIT)/$(UNIT).f),)
UNIT_DIR := $(UNIT)
UNIT_TOP := $(UNIT_TOP_$(UNIT))
else
UNIT_DIR := $(notdir $(patsubst %/,%,$(dir $(firstword $(wildcard rtl/*/$(UNIT).sv)))))
UNIT_TOP := $(UNIT)
endif
UNIT_FLISTS ?= rtl/common/common.f $(if $(UNIT_DIR),rtl/$(UNIT_DIR)/$(UNIT_DIR).f)
endif
