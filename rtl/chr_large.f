+incdir+rtl
rtl/chr_pkg.sv
rtl/chr_prefix_pkg.sv
rtl/chr_raster_pkg.sv
rtl/chr_setup_pkg.sv
rtl/chr_tex_pkg.sv
rtl/chr_mem_port_pkg.sv
rtl/common/chr_ram_pkg.sv
rtl/chr_tex_filter_pkg.sv
rtl/chr_rop_pkg.sv
rtl/chr_tile_buf_load_pkg.sv
rtl/common/chr_fifo.sv
rtl/common/chr_log2.sv
rtl/common/chr_log2_table.sv
rtl/common/chr_ram_1r1w.sv
rtl/common/chr_ram_1rw.sv
rtl/common/chr_recip.sv
rtl/common/chr_recip_table.sv
rtl/common/chr_rr_arb.sv
rtl/common/chr_rst_sync.sv
rtl/common/chr_srgb_dec_table.sv
rtl/common/chr_srgb_enc_table.sv
rtl/chr_cmd.sv
rtl/chr_ctx_sched.sv
rtl/chr_ctx_sched_grant.sv
rtl/chr_ctx_sched_pass.sv
rtl/chr_ctx_sched_slot.sv
rtl/chr_ctx_sched_wait.sv
rtl/chr_dispatch.sv
rtl/chr_hiz.sv
rtl/chr_mem_port.sv
rtl/chr_mem_port_addr.sv
rtl/chr_mem_port_bucket.sv
rtl/chr_mem_port_issue.sv
rtl/chr_mem_port_rd.sv
rtl/chr_mem_port_rd_queue.sv
rtl/chr_mem_port_req.sv
rtl/chr_mem_port_rsp.sv
rtl/chr_mem_port_wr.sv
rtl/chr_order.sv
rtl/chr_order_issue.sv
rtl/chr_order_lane.sv
rtl/chr_order_list.sv
rtl/chr_order_retire.sv
rtl/chr_order_tagq.sv
rtl/chr_raster.sv
rtl/chr_raster_cover.sv
rtl/chr_raster_lane.sv
rtl/chr_raster_prep.sv
rtl/chr_rbe.sv
rtl/chr_regs.sv
rtl/chr_rop.sv
rtl/chr_rop_fp16.sv
rtl/chr_rop_unorm.sv
rtl/chr_setup.sv
rtl/chr_setup_edge.sv
rtl/chr_setup_face.sv
rtl/chr_setup_csa.sv
rtl/chr_setup_mul.sv
rtl/chr_setup_const.sv
rtl/chr_setup_plane.sv
rtl/chr_tex_addr.sv
rtl/chr_tex_addr_desc.sv
rtl/chr_tex_addr_lod.sv
rtl/chr_tex_addr_texel.sv
rtl/chr_tex_cache.sv
rtl/chr_tex_cache_data.sv
rtl/chr_tex_cache_miss.sv
rtl/chr_tex_cache_split.sv
rtl/chr_tex_cache_tag.sv
rtl/chr_tex_decode.sv
rtl/chr_tex_filter.sv
rtl/chr_tex_filter_half.sv
rtl/chr_tex_filter_unorm.sv
rtl/chr_tex_unit.sv
rtl/chr_tile_buf.sv
rtl/chr_tile_buf_load.sv
rtl/chr_tile_buf_load_slot.sv
rtl/chr_tile_buf_load_data.sv
rtl/chr_tile_buf_load_req.sv
rtl/chr_tile_buf_resolve.sv
rtl/chr_tile_buf_store.sv
rtl/chr_tile_buf_track.sv
rtl/chr_tile_fetch.sv
rtl/chr_tile_fetch_state.sv
rtl/chr_tile_fetch_record.sv
rtl/chr_tile_fetch_req.sv
rtl/chr_tile_fetch_table.sv
rtl/chr_zs.sv
rtl/chr_zs_eval.sv
