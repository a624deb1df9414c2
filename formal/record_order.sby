[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions qf_pkg.sv qf_ram_2p.sv fakeregfile_128x64.sv qf_reg_config.sv qf_reg_status.sv qf_apb_regs.sv qf_record_builder.sv qf_record_buffer.sv qf_axis_egress.sv qf_host_if.sv
read_slang -D FORMAL qf_pkg.sv qf_fv_host_records.sv qf_fv_record_order.sv --top qf_fv_record_order -G MaxWords=2
prep -top qf_fv_record_order

[files]
../rtl/pkg/qf_pkg.sv
../rtl/common/qf_ram_2p.sv
../rtl/common/sim/fakeregfile_128x64.sv
../rtl/host/qf_reg_config.sv
../rtl/host/qf_reg_status.sv
../rtl/host/qf_apb_regs.sv
../rtl/host/qf_record_builder.sv
../rtl/host/qf_record_buffer.sv
../rtl/host/qf_axis_egress.sv
../rtl/host/qf_host_if.sv
qf_fv_host_records.sv
qf_fv_record_order.sv
