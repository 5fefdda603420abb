[gold]
plugin -i slang
read_slang -D SYNTHESIS -I @ROOT@/rtl --top chr_hiz @ROOT@/rtl/chr_pkg.sv @ROOT@/rtl/chr_hiz.sv
prep -top chr_hiz
async2sync

[gate]
plugin -i slang
read_slang -D SYNTHESIS -I @ROOT@/rtl --top chr_hiz @ROOT@/rtl/chr_pkg.sv @GATE@/rtl/chr_hiz.sv
prep -top chr_hiz
async2sync

[strategy sat]
use sat
depth 5
