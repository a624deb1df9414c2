rtl/top/qf_glue.sv
