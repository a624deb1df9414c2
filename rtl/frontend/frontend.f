rtl/frontend/qf_fe_fir_coef.sv
rtl/frontend/qf_fe_capture.sv
rtl/frontend/qf_fe_adc_monitor.sv
rtl/frontend/qf_fe_dc_remove.sv
rtl/frontend/qf_fe_mixer.sv
rtl/frontend/qf_fe_fir.sv
rtl/frontend/qf_chan_frontend.sv
