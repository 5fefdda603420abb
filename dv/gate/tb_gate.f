--timescale 1ns/1ps
+define+CHR_GATE_LEVEL
+incdir+rtl
+incdir+dv/tb
+incdir+dv/tests
+incdir+dv/gate
rtl/chr_pkg.sv
dv/models/fakeram7_64x21.sv
dv/models/fakeram7_64x25.sv
dv/models/fakeram7_64x28.sv
dv/models/fakeram7_128x64.sv
dv/models/fakeram7_256x32.sv
dv/models/fakeram7_256x34.sv
dv/models/fakeram7_64x256.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_128x64.sv
dv/tb/chr_tb_pkg.sv
dv/tb/chr_reg_model_pkg.sv
dv/tb/chr_shader_pkg.sv
dv/model/chr_ref_tex_pkg.sv
dv/model/chr_ref_pkg.sv
dv/model/chr_scene_pkg.sv
dv/tb/chr_axi_mem.sv
dv/tb/chr_axil_drv.sv
dv/tb/chr_shader_model.sv
dv/tb/tb_top.sv
