[tasks]
bmc
cover

# Bounded at 14 steps on 4 entries. The cover task shows a tag issued a second
# time at step 11 and a retirement after it at step 12, so the bound reaches tag
# reuse. The retirement of the reused quad itself lies beyond the bound.
[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14
multiclock off

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -D CHR_SMALL -D SYNTHESIS -I . chr_pkg.sv chr_ram_pkg.sv chr_ram_1r1w.sv chr_fifo.sv chr_order_tagq.sv chr_order_list.sv chr_order_issue.sv chr_order_retire.sv chr_order_lane.sv chr_order.sv chr_order_formal.sv --top chr_order_formal -G Depth=4
prep -flatten -top chr_order_formal
memory_map
opt -full
# Payload storage starts at zero so that the unused payload bits fold away.
# Pointers, tags and flags keep arbitrary or reset start values.
setundef -init -zero w:*u_meta* w:*u_result* w:*cov_q* w:*u_early* w:*u_out* w:*u_in.* w:*d2_meta_q* w:*d2_result_q*
opt -full
opt_clean -purge

[files]
../../../rtl/chr_assert.svh
../../../rtl/chr_pkg.sv
../../../rtl/common/chr_ram_pkg.sv
../../../rtl/common/chr_ram_1r1w.sv
../../../rtl/common/chr_fifo.sv
../../../rtl/chr_order_tagq.sv
../../../rtl/chr_order_list.sv
../../../rtl/chr_order_issue.sv
../../../rtl/chr_order_retire.sv
../../../rtl/chr_order_lane.sv
../../../rtl/chr_order.sv
chr_order_formal.sv
