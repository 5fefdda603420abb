# Each side is read on its own and stashed, since both declare the same packages.
plugin -i slang
read_slang -D SYNTHESIS -I @GOLD@ --top chr_zs @GOLD@/chr_pkg.sv @GOLD@/chr_prefix_pkg.sv @GOLD@/common/chr_ram_pkg.sv @GOLD@/common/chr_fifo.sv @GOLD@/common/chr_ram_1r1w.sv @GOLD@/chr_zs.sv @GOLD@/chr_zs_eval.sv
prep -flatten -top chr_zs
memory_map
opt_clean
async2sync
rename chr_zs gold
design -stash gold

plugin -i slang
read_slang -D SYNTHESIS -I @GATE@ --top chr_zs @GATE@/chr_pkg.sv @GATE@/chr_prefix_pkg.sv @GATE@/common/chr_ram_pkg.sv @GATE@/common/chr_fifo.sv @GATE@/common/chr_ram_1r1w.sv @GATE@/chr_zs.sv @GATE@/chr_zs_eval.sv
prep -flatten -top chr_zs
memory_map
opt_clean
async2sync

# The forwarding flag of stage 6 differs while reset is asserted, so it is left unpaired and
# proved through the stage 3 match flags that read it.
cd chr_zs
rename s6_fwd_q s6_fwd_unpaired_q
cd ..
rename chr_zs gate
design -stash gate

# Pairing
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv

# Identical cells of both sides are merged first, so the solver sees only the cells that
# differ. Reset clears stage 2's valid bit, so one clock back is enough. No induction is run,
# since it would take the first clocks after reset as equal without checking them.
opt_merge
opt_clean
equiv_simple -seq 1
equiv_status -assert
