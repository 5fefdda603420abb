# Each side is read on its own and stashed, since both declare the same packages.
plugin -i slang
read_slang -D SYNTHESIS -I @GOLD@ --top chr_regs @GOLD@/chr_pkg.sv @GOLD@/chr_regs.sv
prep -top chr_regs
async2sync
rename chr_regs gold
design -stash gold

plugin -i slang
read_slang -D SYNTHESIS -I @GATE@ --top chr_regs @GATE@/chr_pkg.sv @GATE@/chr_regs.sv
prep -top chr_regs
async2sync
rename chr_regs gate
design -stash gate

# Registers and wires of one name are paired, and each pair is proved over five clocks and
# then by induction.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
