+define+CHR_SMALL
-f dv/unit/zs/tb_chr_zs.f
