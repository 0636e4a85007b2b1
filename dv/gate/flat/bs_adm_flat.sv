// bs_adm with its interface ports flattened under the names the netlist gives them
module bs_adm_flat
  import bs_pkg::*;
#(
    parameter int QUEUE_DEPTH = 16
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  bs_cfg_t     [                  1:0]           cfg,
    input  logic                                          \cand.valid ,
    input  bs_cand_t                                      \cand.cand ,
    input  logic                                          \cand.tok_valid ,
    input  bs_tok_t                                       \cand.tok ,
    output logic        [           RESP_W-1:0]           \th.threshold ,
    output logic        [           FTAG_W-1:0]           \th.frame ,
    input  logic        [       NUM_SCALES-1:0]           \wm.sii_any ,
    input  logic        [NUM_SCALES*ROWSEQ_W-1:0]         \wm.sii_newest ,
    input  logic        [NUM_SCALES*ROWSEQ_W-1:0]         \wm.sii_oldest ,
    input  logic        [       NUM_SCALES-1:0]           \wm.haar_any ,
    input  logic        [NUM_SCALES*ROWSEQ_W-1:0]         \wm.haar_newest ,
    input  logic        [NUM_SCALES*ROWSEQ_W-1:0]         \wm.haar_oldest ,
    input  logic        [NUM_SCALES*(LINE_PERIOD_W+3)-1:0] \wm.haar_age ,
    input  logic        [     NUM_SCALES*4-1:0]           \wm.fbase_valid ,
    input  logic        [NUM_SCALES*4*ROWSEQ_W-1:0]       \wm.fbase ,
    input  logic        [     NUM_SCALES*4-1:0]           \wm.closed ,
    input  logic        [NUM_SCALES*4*ROWSEQ_W-1:0]       \wm.last_seq ,
    output logic        [       NUM_SCALES-1:0]           \q.head_valid ,
    output logic        [NUM_SCALES*$bits(bs_point_t)-1:0] \q.head ,
    output logic                                          \q.admit ,
    output logic        [           FTAG_W-1:0]           \q.admit_frame ,
    output logic        [          EPOCH_W-1:0]           \q.admit_epoch ,
    output logic                                          \q.eof ,
    output logic        [           FTAG_W-1:0]           \q.eof_frame ,
    output logic                                          \q.sof ,
    output logic        [           FTAG_W-1:0]           \q.sof_frame ,
    output logic        [          EPOCH_W-1:0]           \q.sof_epoch ,
    input  logic        [       NUM_SCALES-1:0]           \q.pop ,
    output bs_adm_evt_t                                   evt,
    output logic        [           RESP_W-1:0]           threshold
);
  localparam int POINT_W = $bits(bs_point_t);

  bs_cand_if cand ();
  bs_th_if th ();
  bs_wm_if wm ();
  bs_q_if q ();

  assign cand.valid = \cand.valid ;
  assign cand.cand = \cand.cand ;
  assign cand.tok_valid = \cand.tok_valid ;
  assign cand.tok = \cand.tok ;
  assign \th.threshold = th.threshold;
  assign \th.frame = th.frame;
  assign wm.sii_any = \wm.sii_any ;
  assign wm.sii_newest = \wm.sii_newest ;
  assign wm.sii_oldest = \wm.sii_oldest ;
  assign wm.haar_any = \wm.haar_any ;
  assign wm.haar_newest = \wm.haar_newest ;
  assign wm.haar_oldest = \wm.haar_oldest ;
  assign wm.haar_age = \wm.haar_age ;
  assign wm.fbase_valid = \wm.fbase_valid ;
  assign wm.fbase = \wm.fbase ;
  assign wm.closed = \wm.closed ;
  assign wm.last_seq = \wm.last_seq ;
  assign \q.head_valid = q.head_valid;
  assign \q.admit = q.admit;
  assign \q.admit_frame = q.admit_frame;
  assign \q.admit_epoch = q.admit_epoch;
  assign \q.eof = q.eof;
  assign \q.eof_frame = q.eof_frame;
  assign \q.sof = q.sof;
  assign \q.sof_frame = q.sof_frame;
  assign \q.sof_epoch = q.sof_epoch;
  assign q.pop = \q.pop ;

  // Element 0 of an unpacked array port is the top of the flattened vector
  for (genvar s = 0; s < NUM_SCALES; s++) begin : g_head
    assign \q.head [(NUM_SCALES-1-s)*POINT_W+:POINT_W] = q.head[s];
  end

  bs_adm #(
      .MAX_WIDTH  (320),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_adm (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .cand     (cand),
      .th       (th),
      .wm       (wm),
      .q        (q),
      .evt      (evt),
      .threshold(threshold)
  );

endmodule
