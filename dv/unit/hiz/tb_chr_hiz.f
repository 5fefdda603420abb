+incdir+rtl
rtl/chr_pkg.sv
dv/tb/chr_tb_pkg.sv
rtl/chr_hiz.sv
dv/unit/hiz/tb_chr_hiz.sv
