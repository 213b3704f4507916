rtl/lib/macros/fakeram7_256x256.sv
rtl/lib/macros/fakeram7_64x256.sv
rtl/lib/macros/fakeregfile_64x64.sv
