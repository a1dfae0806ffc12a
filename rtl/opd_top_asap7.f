-f rtl/opd_top.f
syn/models/fakeregfile_128x64.sv
syn/models/fakeregfile_32x46.sv
syn/models/fakeregfile_64x64.sv
