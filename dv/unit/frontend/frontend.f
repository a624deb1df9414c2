-f rtl/common/common.f
-f rtl/frontend/frontend.f
dv/unit/frontend/tb_frontend_top.sv
