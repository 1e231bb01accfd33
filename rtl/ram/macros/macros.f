rtl/ram/macros/fakeram7_2048x39.sv
rtl/ram/macros/fakeram7_256x32.sv
rtl/ram/macros/fakeregfile_64x64.sv
