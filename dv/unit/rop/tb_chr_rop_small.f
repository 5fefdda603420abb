+define+CHR_SMALL
-f dv/unit/rop/tb_chr_rop.f
