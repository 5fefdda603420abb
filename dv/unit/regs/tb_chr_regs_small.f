+define+CHR_SMALL
-f dv/unit/regs/tb_chr_regs.f
