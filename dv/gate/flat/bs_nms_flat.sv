// bs_nms of the layout build (2 streams, one detector lane) with its interface ports
// flattened under the names the netlist gives them
module bs_nms_flat
  import bs_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  bs_cfg_t  [      1:0][           1:0] cfg,
    input  logic                                 \resp.valid ,
    input  logic     [ STREAM_W-1:0]             \resp.stream ,
    input  logic     [    POS_W-1:0]             \resp.y ,
    input  logic     [    POS_W-1:0]             \resp.x ,
    input  logic                                 \resp.eol ,
    input  logic     [2*6*RESP_W-1:0]            \resp.resp ,
    input  logic     [      2*6-1:0]             \resp.lap ,
    input  logic     [      2*6-1:0]             \resp.ok ,
    input  logic                                 \resp.tok_valid ,
    input  logic     [ STREAM_W-1:0]             \resp.tok_stream ,
    input  bs_tok_t                              \resp.tok ,
    output logic                                 \resp.hold ,
    input  logic     [   RESP_W-1:0]             \th[0].threshold ,
    input  logic     [   FTAG_W-1:0]             \th[0].frame ,
    input  logic     [   RESP_W-1:0]             \th[1].threshold ,
    input  logic     [   FTAG_W-1:0]             \th[1].frame ,
    output logic                                 \cand[0].valid ,
    output bs_cand_t                             \cand[0].cand ,
    output logic                                 \cand[0].tok_valid ,
    output bs_tok_t                              \cand[0].tok ,
    output logic                                 \cand[1].valid ,
    output bs_cand_t                             \cand[1].cand ,
    output logic                                 \cand[1].tok_valid ,
    output bs_tok_t                              \cand[1].tok
);

  bs_resp_if resp ();
  bs_th_if th[2] ();
  bs_cand_if cand[2] ();

  assign resp.valid = \resp.valid ;
  assign resp.stream = \resp.stream ;
  assign resp.y = \resp.y ;
  assign resp.x = \resp.x ;
  assign resp.eol = \resp.eol ;
  assign resp.resp = \resp.resp ;
  assign resp.lap = \resp.lap ;
  assign resp.ok = \resp.ok ;
  assign resp.tok_valid = \resp.tok_valid ;
  assign resp.tok_stream = \resp.tok_stream ;
  assign resp.tok = \resp.tok ;
  assign \resp.hold = resp.hold;
  assign th[0].threshold = \th[0].threshold ;
  assign th[0].frame = \th[0].frame ;
  assign th[1].threshold = \th[1].threshold ;
  assign th[1].frame = \th[1].frame ;
  assign \cand[0].valid = cand[0].valid;
  assign \cand[0].cand = cand[0].cand;
  assign \cand[0].tok_valid = cand[0].tok_valid;
  assign \cand[0].tok = cand[0].tok;
  assign \cand[1].valid = cand[1].valid;
  assign \cand[1].cand = cand[1].cand;
  assign \cand[1].tok_valid = cand[1].tok_valid;
  assign \cand[1].tok = cand[1].tok;

  bs_nms #(
      .NUM_STREAMS(2),
      .MAX_WIDTH  (320),
      .DET_LANES  (1)
  ) u_nms (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .resp (resp),
      .th   (th),
      .cand (cand)
  );

endmodule
