+incdir+rtl
rtl/chr_pkg.sv
rtl/chr_tile_buf_load_pkg.sv
rtl/common/chr_fifo.sv
rtl/common/chr_ram_pkg.sv
rtl/common/chr_ram_1r1w.sv
rtl/common/chr_srgb_dec_table.sv
rtl/common/chr_srgb_enc_table.sv
rtl/chr_tile_buf.sv
rtl/chr_tile_buf_load.sv
rtl/chr_tile_buf_load_slot.sv
rtl/chr_tile_buf_load_data.sv
rtl/chr_tile_buf_load_req.sv
rtl/chr_tile_buf_resolve.sv
rtl/chr_tile_buf_store.sv
rtl/chr_tile_buf_track.sv
dv/unit/tile_buf/tb_chr_tile_buf_model_pkg.sv
dv/unit/tile_buf/tb_chr_tile_buf.sv
