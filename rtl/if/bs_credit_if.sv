// Record slot release from bs_wr to bs_sched, and ring fill per stream.
// A slot is released at its record's last W beat, or when the record is dropped.
interface bs_credit_if;
  import bs_pkg::*;

  logic [MAX_ENGINES-1:0]                  release_valid;
  logic [MAX_ENGINES-1:0][SLOT_W-1:0]      release_slot;
  logic [MAX_STREAMS-1:0][RING_IDX_W:0]    ring_fill;
  logic [MAX_STREAMS-1:0]                  out_halted;

  modport src(output release_valid, release_slot, ring_fill, out_halted);
  modport dst(input release_valid, release_slot, ring_fill, out_halted);
endinterface
