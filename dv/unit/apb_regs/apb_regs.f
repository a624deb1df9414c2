-f rtl/common/common.f
-f rtl/host/host.f
rtl/common/sim/fakeregfile_128x64.sv
dv/unit/apb_regs/tb_apb_regs_top.sv
