--timescale 1ns/1ps
-f rtl/chr_large.f
+incdir+rtl
+incdir+dv/tb
+incdir+dv/tests
dv/tb/chr_tb_pkg.sv
dv/tb/chr_reg_model_pkg.sv
dv/tb/chr_shader_pkg.sv
dv/model/chr_ref_tex_pkg.sv
dv/model/chr_ref_pkg.sv
dv/model/chr_scene_pkg.sv
dv/model/chr_scene_iso_pkg.sv
dv/tb/chr_axi_mem.sv
dv/tb/chr_axil_drv.sv
dv/tb/chr_shader_model.sv
dv/formal/tex_cache/chr_tex_cache_miss_sva.sv
dv/tests/chr_iso_split_mon.sv
dv/tb/tb_top.sv
