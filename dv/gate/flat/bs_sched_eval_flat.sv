// bs_sched_eval with its watermark port flattened under the names the netlist gives it
module bs_sched_eval_flat
  import bs_pkg::*;
  import bs_sched_pkg::*;
#(
    parameter int SCALE = 0,
    localparam int TAGS = 1 << FTAG_W
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  bs_cfg_t     [         1:0]                 cfg,
    input  logic                                       head_valid,
    input  bs_point_t                                  head,
    input  logic                                       pop,
    input  logic        [NUM_SCALES-1:0]               \wm.sii_any ,
    input  logic        [NUM_SCALES-1:0][ROWSEQ_W-1:0] \wm.sii_newest ,
    input  logic        [NUM_SCALES-1:0][ROWSEQ_W-1:0] \wm.sii_oldest ,
    input  logic        [NUM_SCALES-1:0]               \wm.haar_any ,
    input  logic        [NUM_SCALES-1:0][ROWSEQ_W-1:0] \wm.haar_newest ,
    input  logic        [NUM_SCALES-1:0][ROWSEQ_W-1:0] \wm.haar_oldest ,
    input  logic [NUM_SCALES-1:0][LINE_PERIOD_W+2:0]   \wm.haar_age ,
    input  logic        [NUM_SCALES-1:0][TAGS-1:0]     \wm.fbase_valid ,
    input  logic [NUM_SCALES-1:0][TAGS-1:0][ROWSEQ_W-1:0] \wm.fbase ,
    input  logic        [NUM_SCALES-1:0][TAGS-1:0]     \wm.closed ,
    input  logic [NUM_SCALES-1:0][TAGS-1:0][ROWSEQ_W-1:0] \wm.last_seq ,
    input  logic                                       newest_valid,
    input  logic        [    FTAG_W-1:0]               newest_frame,
    input  logic        [   EPOCH_W-1:0]               out_epoch,
    output logic                                       flags_ok,
    output logic                                       stale,
    output logic                                       epoch_ok,
    output logic                                       ready,
    output logic                                       dead,
    output logic                                       upright,
    output logic        [    TIME_W-1:0]               time_left
);

  bs_wm_if wm ();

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

  bs_sched_eval #(
      .SCALE    (SCALE),
      .ORIENT_EN(1'b1)
  ) u_eval (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .head_valid  (head_valid),
      .head        (head),
      .pop         (pop),
      .wm          (wm),
      .newest_valid(newest_valid),
      .newest_frame(newest_frame),
      .out_epoch   (out_epoch),
      .flags_ok    (flags_ok),
      .stale       (stale),
      .epoch_ok    (epoch_ok),
      .ready       (ready),
      .dead        (dead),
      .upright     (upright),
      .time_left   (time_left)
  );
endmodule
