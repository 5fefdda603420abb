[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 8
bmc: mode bmc
bmc: depth 24
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D CHR_SMALL -D SYNTHESIS -I . chr_pkg.sv chr_tex_pkg.sv chr_rr_arb.sv chr_tex_cache_miss.sv chr_tex_cache_miss_formal.sv --top chr_tex_cache_miss_formal
prep -top chr_tex_cache_miss_formal

[files]
../../../rtl/chr_assert.svh
../../../rtl/chr_pkg.sv
../../../rtl/chr_tex_pkg.sv
../../../rtl/common/chr_rr_arb.sv
../../../rtl/chr_tex_cache_miss.sv
chr_tex_cache_miss_formal.sv
