rtl/passage/qf_passage_envelope.sv
rtl/passage/qf_passage_chan.sv
rtl/passage/qf_passage_fuse_time.sv
rtl/passage/qf_passage_fusion.sv
