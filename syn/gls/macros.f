rtl/common/fakeram7_256x256.sv
rtl/common/fakeram7_128x64.sv
rtl/common/fakeregfile_128x64.sv
rtl/common/fakeregfile_64x64.sv
rtl/common/fakeregfile_32x46.sv
