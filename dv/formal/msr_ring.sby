# No sample from a retired row, on one store ring (bs_msr_ring with bs_msr_rd and its four
# bank RAMs) at 6 slots and 4 columns. sii and haar: unbounded proofs by k-induction
# (depth 3) on the SII and the Haar ring: a bank is read only for the slot of one of the
# two requested rows, and only while that row is among the last 6 started, live, with the
# requested frame tag, and a row reported ok that the border rule sends to the store is
# such a row. cover: a read of two live rows, a lost row and a bank read of the oldest
# live row within 30 cycles.
[tasks]
sii
haar
cover

[options]
sii: mode prove
sii: depth 3
haar: mode prove
haar: depth 3
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
sii: read_slang -DFORMAL --top fv_msr_ring bs_pkg.sv bs_srd_if.sv bs_msr_pkg.sv bs_ram_1r1w_pack.sv bs_msr_rd.sv bs_msr_ring.sv fv_msr_ring.sv
cover: read_slang -DFORMAL --top fv_msr_ring bs_pkg.sv bs_srd_if.sv bs_msr_pkg.sv bs_ram_1r1w_pack.sv bs_msr_rd.sv bs_msr_ring.sv fv_msr_ring.sv
haar: read_slang -DFORMAL --top fv_msr_ring -G HAAR=1 bs_pkg.sv bs_srd_if.sv bs_msr_pkg.sv bs_ram_1r1w_pack.sv bs_msr_rd.sv bs_msr_ring.sv fv_msr_ring.sv
prep -top fv_msr_ring

[files]
rtl/pkg/bs_pkg.sv
rtl/if/bs_srd_if.sv
rtl/msr/bs_msr_pkg.sv
rtl/ram/bs_ram_1r1w_pack.sv
rtl/msr/bs_msr_rd.sv
rtl/msr/bs_msr_ring.sv
dv/formal/fv_msr_ring.sv
