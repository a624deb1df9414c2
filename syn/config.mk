# Layout of one unit on ASAP7

export PLATFORM = asap7
export DESIGN_NAME ?= qf_host_if
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraints.sdc

# Time both corners, the slow one first
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Add the register-file and RAM macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export MACRO_PLACE_HALO = 2 2

# The macro has no layout of its own in the platform, so its GDS cell stays empty.
export GDS_ALLOW_EMPTY = fake.*

# Size the core
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Widen the host's die for its pins
# Its status input and configuration output hold about 2,950 pins, and with the rest they need more
# than the edge of a die at 40 % utilisation takes.
ifeq ($(DESIGN_NAME),qf_host_if)
export CORE_UTILIZATION = 36
endif
