rtl/common/sim/fakeregfile_128x64.sv
rtl/common/sim/fakeram7_256x32.sv
