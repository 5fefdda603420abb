+define+CHR_SMALL
-f dv/unit/tex_cache/tb_chr_tex_filter.f
