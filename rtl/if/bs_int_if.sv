// Integral stream from bs_iig to its bs_msr. No backpressure: one value per clock at most.
// A start-of-frame token applies before a beat in the same cycle, an end-of-frame token after it.
interface bs_int_if;
  import bs_pkg::*;

  logic                   valid;
  logic [POS_W-1:0]       x;
  logic [POS_W-1:0]       y;
  logic [SII_W-1:0]       value;
  logic                   eol;
  logic                   tok_valid;
  bs_tok_t                tok;

  modport src(output valid, x, y, value, eol, tok_valid, tok);
  modport dst(input valid, x, y, value, eol, tok_valid, tok);
endinterface
