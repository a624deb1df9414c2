UNIT_TESTS += apb_regs
apb_regs_TOP := tb_apb_regs_top
apb_regs_FLIST := dv/unit/apb_regs/apb_regs.f
apb_regs_CPP := dv/unit/apb_regs/tb_apb_regs.cpp
apb_regs_DEPS := sw/qf_regs.h
apb_regs_VFLAGS := -CFLAGS -I$(abspath sw)
apb_regs_ARGS := +seed=1

# Regenerate the register header after a change to its table or to CfgReset
.PHONY: regmap
regmap:
	python3 sw/regmap.py --header sw/qf_regs.h
