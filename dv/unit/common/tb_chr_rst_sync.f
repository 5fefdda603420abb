+incdir+rtl
rtl/common/chr_rst_sync.sv
dv/unit/common/tb_chr_rst_sync.sv
