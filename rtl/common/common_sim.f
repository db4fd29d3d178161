rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram7_2048x39.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/macros/fakeram7_256x34.sv
rtl/common/macros/fakeram7_64x21.sv
rtl/common/macros/fakeram7_64x25.sv
rtl/common/macros/fakeram7_64x256.sv
rtl/common/macros/fakeram7_64x28.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
