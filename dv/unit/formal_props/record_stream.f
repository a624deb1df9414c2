-f rtl/common/sim.f
-f rtl/common/common.f
-f rtl/host/host.f
formal/qf_fv_host_records.sv
formal/qf_fv_record_stream.sv
