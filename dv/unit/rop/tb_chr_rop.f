+incdir+rtl
rtl/chr_pkg.sv
rtl/chr_prefix_pkg.sv
rtl/chr_rop_pkg.sv
dv/tb/chr_tb_pkg.sv
rtl/common/chr_srgb_dec_table.sv
rtl/common/chr_srgb_enc_table.sv
rtl/chr_rop_fp16.sv
rtl/chr_rop_unorm.sv
rtl/chr_rop.sv
dv/unit/rop/tb_chr_rop.sv
