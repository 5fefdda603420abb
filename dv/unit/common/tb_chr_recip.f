+incdir+rtl
rtl/chr_pkg.sv
rtl/common/chr_recip_table.sv
rtl/common/chr_recip.sv
dv/unit/common/tb_chr_recip.sv
