rtl/framer/qf_framer_detect.sv
rtl/framer/qf_framer.sv
