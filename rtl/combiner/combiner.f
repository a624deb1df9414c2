rtl/combiner/qf_comb_window.sv
rtl/combiner/qf_combiner.sv
