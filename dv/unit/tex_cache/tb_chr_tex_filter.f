+incdir+rtl
rtl/chr_pkg.sv
rtl/chr_tex_pkg.sv
rtl/chr_tex_filter_pkg.sv
dv/tb/chr_tb_pkg.sv
rtl/common/chr_ram_pkg.sv
rtl/common/chr_ram_1r1w.sv
rtl/common/chr_fifo.sv
rtl/common/chr_srgb_dec_table.sv
rtl/chr_tex_decode.sv
rtl/chr_tex_filter_unorm.sv
rtl/chr_tex_filter_half.sv
rtl/chr_tex_filter.sv
dv/unit/tex_cache/tb_chr_tex_filter.sv
