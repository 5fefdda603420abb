+incdir+rtl
rtl/chr_pkg.sv
rtl/chr_tex_pkg.sv
dv/tb/chr_tb_pkg.sv
rtl/common/chr_ram_pkg.sv
rtl/common/chr_ram_1r1w.sv
rtl/common/chr_fifo.sv
rtl/common/chr_rr_arb.sv
rtl/chr_tex_cache_miss.sv
rtl/chr_tex_cache_split.sv
rtl/chr_tex_cache_tag.sv
rtl/chr_tex_cache_data.sv
rtl/chr_tex_cache.sv
dv/unit/tex_cache/tb_chr_tex_cache.sv
