// Claim table from bs_sched to bs_sri: the engine that owns each (stream, scale) store.
interface bs_claim_if;
  import bs_pkg::*;

  logic [MAX_STREAMS-1:0][NUM_SCALES-1:0]               valid;
  logic [MAX_STREAMS-1:0][NUM_SCALES-1:0][ENGINE_W-1:0] owner;

  modport src(output valid, owner);
  modport dst(input valid, owner);
endinterface
