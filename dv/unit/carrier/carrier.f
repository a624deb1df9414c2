-f rtl/common/common.f
-f rtl/carrier/carrier.f
dv/unit/carrier/tb_carrier_top.sv
