+define+JSL_RAM_MACROS
rtl/common/fakeregfile_128x64.sv
rtl/common/fakeregfile_64x64.sv
rtl/common/fakeregfile_32x46.sv
rtl/common/fakeram_256x64.sv
