+incdir+rtl
rtl/chr_pkg.sv
rtl/common/chr_log2_table.sv
rtl/common/chr_log2.sv
dv/unit/common/tb_chr_log2.sv
