rtl/ram/models/fakeram7_128x64.sv
rtl/ram/models/fakeram7_256x256.sv
rtl/ram/models/fakeram7_256x32.sv
rtl/ram/models/fakeram7_64x256.sv
rtl/ram/models/fakeregfile_128x64.sv
rtl/ram/models/fakeregfile_32x46.sv
rtl/ram/models/fakeregfile_64x64.sv
