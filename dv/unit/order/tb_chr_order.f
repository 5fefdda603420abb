+incdir+rtl
rtl/chr_pkg.sv
dv/tb/chr_tb_pkg.sv
rtl/common/chr_ram_pkg.sv
rtl/common/chr_ram_1r1w.sv
rtl/common/chr_fifo.sv
rtl/chr_order_tagq.sv
rtl/chr_order_issue.sv
rtl/chr_order_lane.sv
rtl/chr_order_list.sv
rtl/chr_order_retire.sv
rtl/chr_order.sv
dv/unit/order/tb_chr_order.sv
