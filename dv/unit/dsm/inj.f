-f rtl/common/common.f
-f rtl/selftest/selftest.f
dv/unit/dsm/tb_inj_top.sv
