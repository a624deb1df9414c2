rtl/carrier/qf_cr_cordic.sv
rtl/carrier/qf_cr_cos_table.sv
rtl/carrier/qf_cr_loop.sv
rtl/carrier/qf_cr_lock.sv
rtl/carrier/qf_cr_slip.sv
rtl/carrier/qf_carrier_recovery.sv
