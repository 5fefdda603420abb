+incdir+rtl
rtl/common/chr_ram_pkg.sv
rtl/common/chr_ram_1rw.sv
dv/unit/common/tb_chr_ram_1rw.sv
