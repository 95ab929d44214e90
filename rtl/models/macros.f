rtl/models/fakeregfile_64x64.sv
