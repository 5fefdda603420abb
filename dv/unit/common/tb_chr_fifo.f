+incdir+rtl
rtl/common/chr_ram_pkg.sv
rtl/common/chr_ram_1r1w.sv
rtl/common/chr_fifo.sv
dv/unit/common/tb_chr_fifo.sv
