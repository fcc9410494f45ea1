+define+JSL_RAM_MACROS
rtl/common/jsl_macro_regfile.sv
rtl/common/jsl_macro_ram.sv
rtl/common/fakeregfile_128x64.sv
rtl/common/fakeregfile_64x64.sv
rtl/common/fakeregfile_32x46.sv
rtl/common/fakeram7_2048x39.sv
rtl/common/fakeram7_256x256.sv
rtl/common/fakeram_256x128.sv
rtl/common/fakeram_256x64.sv
rtl/common/fakeram_512x8.sv
