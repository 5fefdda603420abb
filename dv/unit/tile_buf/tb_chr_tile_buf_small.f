+define+CHR_SMALL
-f dv/unit/tile_buf/tb_chr_tile_buf.f
