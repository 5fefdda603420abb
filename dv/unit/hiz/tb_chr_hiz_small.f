+define+CHR_SMALL
-f dv/unit/hiz/tb_chr_hiz.f
