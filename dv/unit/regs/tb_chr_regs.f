+incdir+rtl
+incdir+build/common/regs
rtl/chr_pkg.sv
rtl/chr_regs.sv
dv/unit/regs/tb_chr_regs.sv
