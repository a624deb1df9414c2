rtl/selftest/qf_selftest_sine.sv
rtl/selftest/qf_selftest_efm.sv
rtl/selftest/qf_selftest_telegram.sv
rtl/selftest/qf_selftest_carrier.sv
rtl/selftest/qf_selftest_injector.sv
