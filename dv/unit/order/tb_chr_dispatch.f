+incdir+rtl
rtl/chr_pkg.sv
dv/tb/chr_tb_pkg.sv
rtl/common/chr_ram_1r1w.sv
rtl/common/chr_fifo.sv
rtl/common/chr_recip_table.sv
rtl/common/chr_recip.sv
rtl/chr_dispatch.sv
dv/unit/order/tb_chr_dispatch.sv
