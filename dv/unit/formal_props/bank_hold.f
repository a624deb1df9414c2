-f rtl/common/common.f
-f rtl/framer/framer.f
formal/qf_fv_bank_hold.sv
