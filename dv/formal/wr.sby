# Exactly once through bs_wr and picks only with a pending place in the matcher, two streams,
# one engine (prove2, reset2: two), record data left out
[tasks]
prove
prove2
reset
reset2
cover
reset_cover

[options]
prove: mode prove
prove: depth 1
prove2: mode prove
prove2: depth 1
reset: mode prove
reset: depth 1
reset2: mode prove
reset2: depth 1
cover: mode cover
cover: depth 40
reset_cover: mode cover
reset_cover: depth 24

[engines]
prove: smtbmc bitwuzla
prove2: smtbmc bitwuzla
reset: smtbmc bitwuzla
reset2: smtbmc bitwuzla
cover: btor btormc
reset_cover: smtbmc yices

[script]
prove: read_slang -DFORMAL --top fv_wr bs_pkg.sv bs_rec_if.sv bs_credit_if.sv bs_mtap_if.sv bs_mentry_if.sv bs_mring_if.sv bs_ram_1r1w.sv bs_wr_pkg.sv bs_wr_fifo.sv bs_wr_ring.sv bs_wr_wch.sv bs_wr_slots.sv bs_wr_arb.sv bs_wr_resp.sv bs_wr_entry.sv bs_wr_tap.sv bs_wr.sv fv_wr.sv
prove2: read_slang -DFORMAL --top fv_wr -G NE=2 bs_pkg.sv bs_rec_if.sv bs_credit_if.sv bs_mtap_if.sv bs_mentry_if.sv bs_mring_if.sv bs_ram_1r1w.sv bs_wr_pkg.sv bs_wr_fifo.sv bs_wr_ring.sv bs_wr_wch.sv bs_wr_slots.sv bs_wr_arb.sv bs_wr_resp.sv bs_wr_entry.sv bs_wr_tap.sv bs_wr.sv fv_wr.sv
reset: read_slang -DFORMAL -DFV_RESET --top fv_wr bs_pkg.sv bs_rec_if.sv bs_credit_if.sv bs_mtap_if.sv bs_mentry_if.sv bs_mring_if.sv bs_ram_1r1w.sv bs_wr_pkg.sv bs_wr_fifo.sv bs_wr_ring.sv bs_wr_wch.sv bs_wr_slots.sv bs_wr_arb.sv bs_wr_resp.sv bs_wr_entry.sv bs_wr_tap.sv bs_wr.sv fv_wr.sv
reset2: read_slang -DFORMAL -DFV_RESET --top fv_wr -G NE=2 bs_pkg.sv bs_rec_if.sv bs_credit_if.sv bs_mtap_if.sv bs_mentry_if.sv bs_mring_if.sv bs_ram_1r1w.sv bs_wr_pkg.sv bs_wr_fifo.sv bs_wr_ring.sv bs_wr_wch.sv bs_wr_slots.sv bs_wr_arb.sv bs_wr_resp.sv bs_wr_entry.sv bs_wr_tap.sv bs_wr.sv fv_wr.sv
reset_cover: read_slang -DFORMAL -DFV_RESET --top fv_wr bs_pkg.sv bs_rec_if.sv bs_credit_if.sv bs_mtap_if.sv bs_mentry_if.sv bs_mring_if.sv bs_ram_1r1w.sv bs_wr_pkg.sv bs_wr_fifo.sv bs_wr_ring.sv bs_wr_wch.sv bs_wr_slots.sv bs_wr_arb.sv bs_wr_resp.sv bs_wr_entry.sv bs_wr_tap.sv bs_wr.sv fv_wr.sv
cover: read_slang -DFORMAL -DFV_COVER --top fv_wr bs_pkg.sv bs_rec_if.sv bs_credit_if.sv bs_mtap_if.sv bs_mentry_if.sv bs_mring_if.sv bs_ram_1r1w.sv bs_wr_pkg.sv bs_wr_fifo.sv bs_wr_ring.sv bs_wr_wch.sv bs_wr_slots.sv bs_wr_arb.sv bs_wr_resp.sv bs_wr_entry.sv bs_wr_tap.sv bs_wr.sv fv_wr.sv
prep -top fv_wr
# Ring room and halt, the ring address and the window check are cut to free values, so
# records are accounted for whatever the rings and windows decide. The address arithmetic
# is checked against the model in simulation.
cutpoint fv_wr/w:*u_wr.room fv_wr/w:*u_wr.halted fv_wr/w:*u_wr.s3_addr fv_wr/w:*u_wr.s4_low_ok fv_wr/w:*u_wr.s5_high_ok

[files]
rtl/pkg/bs_pkg.sv
rtl/if/bs_rec_if.sv
rtl/if/bs_credit_if.sv
rtl/if/bs_mtap_if.sv
rtl/if/bs_mentry_if.sv
rtl/if/bs_mring_if.sv
rtl/ram/bs_ram_1r1w.sv
rtl/wr/bs_wr_pkg.sv
rtl/wr/bs_wr_fifo.sv
rtl/wr/bs_wr_ring.sv
rtl/wr/bs_wr_wch.sv
rtl/wr/bs_wr_slots.sv
rtl/wr/bs_wr_arb.sv
rtl/wr/bs_wr_resp.sv
rtl/wr/bs_wr_entry.sv
rtl/wr/bs_wr_tap.sv
rtl/wr/bs_wr.sv
dv/formal/fv_wr.sv
