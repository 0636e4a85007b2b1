# Exactly once, admission side: every point that bs_adm writes into its queues
# (bs_adm_queue, four scales of four entries) becomes the head of its queue in admission
# order and is popped once. prove: unbounded proof by k-induction of the queue counts and
# of the watched point's order and payload. cover: the watched point popped behind three
# others and popped from a full queue within 30 cycles.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top fv_adm_queue bs_pkg.sv bs_ram_1r1w.sv bs_adm_pkg.sv bs_adm_queue.sv fv_adm_queue.sv
prep -top fv_adm_queue

[files]
rtl/pkg/bs_pkg.sv
rtl/ram/bs_ram_1r1w.sv
rtl/adm/bs_adm_pkg.sv
rtl/adm/bs_adm_queue.sv
dv/formal/fv_adm_queue.sv
