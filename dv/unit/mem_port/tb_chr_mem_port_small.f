+define+CHR_SMALL
-f dv/unit/mem_port/tb_chr_mem_port.f
