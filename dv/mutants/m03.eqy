[gold]
plugin -i slang
read_slang -D SYNTHESIS -I @ROOT@/rtl --top chr_regs @ROOT@/rtl/chr_pkg.sv @ROOT@/rtl/chr_regs.sv
prep -top chr_regs
async2sync

[gate]
plugin -i slang
read_slang -D SYNTHESIS -I @ROOT@/rtl --top chr_regs @ROOT@/rtl/chr_pkg.sv @GATE@/rtl/chr_regs.sv
prep -top chr_regs
async2sync

# The decoded address is cut loose otherwise, which allows a global-page id that the
# decoder never produces.
[match *]
gold-nomatch wr_dec*
gate-nomatch wr_dec*

[strategy sat]
use sat
depth 5
