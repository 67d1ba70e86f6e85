dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
