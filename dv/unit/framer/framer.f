-f rtl/common/common.f
-f rtl/framer/framer.f
dv/unit/framer/tb_framer_top.sv
