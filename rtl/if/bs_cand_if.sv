// Candidates and frame tokens from bs_nms to one stream's bs_adm, in order.
// No backpressure: bs_adm takes a candidate or a token every clock.
interface bs_cand_if;
  import bs_pkg::*;

  logic     valid;
  bs_cand_t cand;
  logic     tok_valid;
  bs_tok_t  tok;

  modport src(output valid, cand, tok_valid, tok);
  modport dst(input valid, cand, tok_valid, tok);
endinterface
