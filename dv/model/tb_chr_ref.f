rtl/chr_pkg.sv
dv/tb/chr_tb_pkg.sv
dv/tb/chr_shader_pkg.sv
dv/model/chr_ref_tex_pkg.sv
dv/model/chr_ref_pkg.sv
dv/model/chr_scene_pkg.sv
dv/model/tb_chr_ref.sv
