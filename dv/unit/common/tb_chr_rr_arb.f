+incdir+rtl
rtl/common/chr_rr_arb.sv
dv/unit/common/tb_chr_rr_arb.sv
