+incdir+rtl
rtl/common/chr_ram_pkg.sv
rtl/common/chr_ram_1r1w.sv
dv/unit/common/tb_chr_ram_1r1w.sv
