rtl/macros/fakeregfile_64x64.sv
