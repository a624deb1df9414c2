rtl/framer/qf_framer_detect.sv
rtl/framer/qf_framer_copy.sv
rtl/framer/qf_framer_banks.sv
rtl/framer/qf_framer.sv
