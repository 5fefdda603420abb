+define+CHR_USE_MACROS
-f dv/unit/common/tb_chr_ram_1r1w.f
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_128x64.sv
