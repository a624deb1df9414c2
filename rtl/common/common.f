rtl/pkg/qf_pkg.sv
rtl/common/qf_sync_2ff.sv
rtl/common/qf_reset_sync.sv
rtl/common/qf_ram_2p.sv
rtl/common/qf_ram_1p.sv
rtl/common/qf_divider.sv
