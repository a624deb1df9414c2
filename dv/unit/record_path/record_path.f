-f rtl/common/common.f
-f rtl/host/host.f
rtl/common/sim/fakeregfile_128x64.sv
dv/unit/record_path/tb_record_path_top.sv
