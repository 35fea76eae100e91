rtl/common/sim/fakeram7_256x34.sv
rtl/common/sim/fakeram7_2048x39.sv
rtl/common/sim/fakeregfile_64x64.sv
