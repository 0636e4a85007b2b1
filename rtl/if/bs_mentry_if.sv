// Match entries from bs_match to bs_wr, one 16-byte entry per transfer, and the end of
// each entry in bs_wr (written, dropped or refused by a bus error), per stream in order.
interface bs_mentry_if;
  import bs_pkg::*;

  logic                   valid;
  logic                   ready;
  logic [STREAM_W-1:0]    stream;
  bs_match_entry_t        entry;
  logic [MAX_STREAMS-1:0] ended;

  modport src(output valid, stream, entry, input ready, ended);
  modport dst(input valid, stream, entry, output ready, ended);
endinterface
