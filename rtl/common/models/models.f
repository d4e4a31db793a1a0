rtl/common/models/fakeram7_128x64.sv
rtl/common/models/fakeram7_2048x39.sv
rtl/common/models/fakeram7_256x32.sv
rtl/common/models/fakeram7_64x256.sv
rtl/common/models/fakeregfile_128x64.sv
rtl/common/models/fakeregfile_32x46.sv
rtl/common/models/fakeregfile_64x64.sv
