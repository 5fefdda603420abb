+incdir+rtl
rtl/chr_pkg.sv
rtl/chr_prefix_pkg.sv
dv/tb/chr_tb_pkg.sv
dv/tb/chr_shader_pkg.sv
dv/model/chr_ref_tex_pkg.sv
dv/model/chr_ref_pkg.sv
rtl/common/chr_ram_pkg.sv
rtl/common/chr_ram_1r1w.sv
rtl/common/chr_fifo.sv
rtl/chr_zs_eval.sv
rtl/chr_zs.sv
dv/unit/zs/tb_chr_zs.sv
