# Row 70: bs_wr with and without the fault, at the default sizes
[gold]
read_slang --allow-toplevel-iface-ports --top bs_wr \
  --blackboxed-module bs_wr_fifo \
  --blackboxed-module bs_wr_ring \
  --blackboxed-module bs_wr_wch \
  --blackboxed-module bs_wr_slots \
  --blackboxed-module bs_wr_arb \
  --blackboxed-module bs_wr_resp \
  --blackboxed-module bs_wr_entry \
  --blackboxed-module bs_ram_1r1w \
  @GOLD@/rtl/pkg/bs_pkg.sv \
  @GOLD@/rtl/if/bs_rec_if.sv \
  @GOLD@/rtl/if/bs_credit_if.sv \
  @GOLD@/rtl/if/bs_mtap_if.sv \
  @GOLD@/rtl/if/bs_mentry_if.sv \
  @GOLD@/rtl/if/bs_mring_if.sv \
  @GOLD@/rtl/ram/bs_ram_1r1w.sv \
  @GOLD@/rtl/wr/bs_wr_pkg.sv \
  @GOLD@/rtl/wr/bs_wr_fifo.sv \
  @GOLD@/rtl/wr/bs_wr_ring.sv \
  @GOLD@/rtl/wr/bs_wr_wch.sv \
  @GOLD@/rtl/wr/bs_wr_slots.sv \
  @GOLD@/rtl/wr/bs_wr_arb.sv \
  @GOLD@/rtl/wr/bs_wr_resp.sv \
  @GOLD@/rtl/wr/bs_wr_entry.sv \
  @GOLD@/rtl/wr/bs_wr_tap.sv \
  @GOLD@/rtl/wr/bs_wr.sv
prep -top bs_wr
opt_clean -purge

[gate]
read_slang --allow-toplevel-iface-ports --top bs_wr \
  --blackboxed-module bs_wr_fifo \
  --blackboxed-module bs_wr_ring \
  --blackboxed-module bs_wr_wch \
  --blackboxed-module bs_wr_slots \
  --blackboxed-module bs_wr_arb \
  --blackboxed-module bs_wr_resp \
  --blackboxed-module bs_wr_entry \
  --blackboxed-module bs_ram_1r1w \
  rtl/pkg/bs_pkg.sv \
  rtl/if/bs_rec_if.sv \
  rtl/if/bs_credit_if.sv \
  rtl/if/bs_mtap_if.sv \
  rtl/if/bs_mentry_if.sv \
  rtl/if/bs_mring_if.sv \
  rtl/ram/bs_ram_1r1w.sv \
  rtl/wr/bs_wr_pkg.sv \
  rtl/wr/bs_wr_fifo.sv \
  rtl/wr/bs_wr_ring.sv \
  rtl/wr/bs_wr_wch.sv \
  rtl/wr/bs_wr_slots.sv \
  rtl/wr/bs_wr_arb.sv \
  rtl/wr/bs_wr_resp.sv \
  rtl/wr/bs_wr_entry.sv \
  rtl/wr/bs_wr_tap.sv \
  rtl/wr/bs_wr.sv
prep -top bs_wr
opt_clean -purge

[strategy sat]
use sat
depth 2
