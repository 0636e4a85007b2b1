// Hessian response rows from bs_det to bs_nms, LANES columns per beat, with frame tokens
// in order. A token never shares a cycle with a beat. bs_det starts no row or token while
// hold is high, and never stops a row once started.
interface bs_resp_if #(
    parameter int LANES = 2
);
  import bs_pkg::*;

  localparam int MAPS = 6;

  logic                                         valid;
  logic    [STREAM_W-1:0]                       stream;
  logic    [   POS_W-1:0]                       y;
  logic    [   POS_W-1:0]                       x;
  logic                                         eol;
  logic    [   LANES-1:0][MAPS-1:0][RESP_W-1:0] resp;
  logic    [   LANES-1:0][MAPS-1:0]             lap;
  logic    [   LANES-1:0][MAPS-1:0]             ok;
  logic                                         tok_valid;
  logic    [STREAM_W-1:0]                       tok_stream;
  bs_tok_t                                      tok;
  logic                                         hold;

  modport src(
      output valid, stream, y, x, eol, resp, lap, ok, tok_valid, tok_stream, tok,
      input hold
  );
  modport dst(
      input valid, stream, y, x, eol, resp, lap, ok, tok_valid, tok_stream, tok,
      output hold
  );
endinterface
