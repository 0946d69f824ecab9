rtl/mem/macros/fakeram_512x8.sv
rtl/mem/macros/bmt_regfile_model.sv
rtl/mem/macros/fakeregfile_32x46.sv
rtl/mem/macros/fakeregfile_64x64.sv
rtl/mem/macros/fakeregfile_128x64.sv
