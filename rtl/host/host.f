rtl/host/qf_reg_config.sv
rtl/host/qf_reg_status.sv
rtl/host/qf_apb_regs.sv
rtl/host/qf_record_builder.sv
rtl/host/qf_record_buffer.sv
rtl/host/qf_axis_egress.sv
rtl/host/qf_host_if.sv
