// bs_sched of the layout build (2 streams, 1 engine, or 3 engines with BS_GATE_ENGINES3)
// with its interface ports flattened under the names the netlist gives them
module bs_sched_flat
  import bs_pkg::*;
#(
`ifdef BS_GATE_ENGINES3
    localparam int NUM_ENGINES = 3
`else
    localparam int NUM_ENGINES = 1
`endif
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  bs_cfg_t                                [1:0][1:0] cfg,
    input  logic                                              halt,
    input  logic                             [NUM_SCALES-1:0] \q[0].head_valid ,
    input  logic           [NUM_SCALES*$bits(bs_point_t)-1:0] \q[0].head ,
    input  logic                                              \q[0].admit ,
    input  logic                                 [FTAG_W-1:0] \q[0].admit_frame ,
    input  logic                                [EPOCH_W-1:0] \q[0].admit_epoch ,
    input  logic                                              \q[0].eof ,
    input  logic                                 [FTAG_W-1:0] \q[0].eof_frame ,
    input  logic                                              \q[0].sof ,
    input  logic                                 [FTAG_W-1:0] \q[0].sof_frame ,
    input  logic                                [EPOCH_W-1:0] \q[0].sof_epoch ,
    output logic                             [NUM_SCALES-1:0] \q[0].pop ,
    input  logic                             [NUM_SCALES-1:0] \q[1].head_valid ,
    input  logic           [NUM_SCALES*$bits(bs_point_t)-1:0] \q[1].head ,
    input  logic                                              \q[1].admit ,
    input  logic                                 [FTAG_W-1:0] \q[1].admit_frame ,
    input  logic                                [EPOCH_W-1:0] \q[1].admit_epoch ,
    input  logic                                              \q[1].eof ,
    input  logic                                 [FTAG_W-1:0] \q[1].eof_frame ,
    input  logic                                              \q[1].sof ,
    input  logic                                 [FTAG_W-1:0] \q[1].sof_frame ,
    input  logic                                [EPOCH_W-1:0] \q[1].sof_epoch ,
    output logic                             [NUM_SCALES-1:0] \q[1].pop ,
    input  logic                             [NUM_SCALES-1:0] \wm[0].sii_any ,
    input  logic                    [NUM_SCALES*ROWSEQ_W-1:0] \wm[0].sii_newest ,
    input  logic                    [NUM_SCALES*ROWSEQ_W-1:0] \wm[0].sii_oldest ,
    input  logic                             [NUM_SCALES-1:0] \wm[0].haar_any ,
    input  logic                    [NUM_SCALES*ROWSEQ_W-1:0] \wm[0].haar_newest ,
    input  logic                    [NUM_SCALES*ROWSEQ_W-1:0] \wm[0].haar_oldest ,
    input  logic           [NUM_SCALES*(LINE_PERIOD_W+3)-1:0] \wm[0].haar_age ,
    input  logic                           [NUM_SCALES*4-1:0] \wm[0].fbase_valid ,
    input  logic                  [NUM_SCALES*4*ROWSEQ_W-1:0] \wm[0].fbase ,
    input  logic                           [NUM_SCALES*4-1:0] \wm[0].closed ,
    input  logic                  [NUM_SCALES*4*ROWSEQ_W-1:0] \wm[0].last_seq ,
    input  logic                             [NUM_SCALES-1:0] \wm[1].sii_any ,
    input  logic                    [NUM_SCALES*ROWSEQ_W-1:0] \wm[1].sii_newest ,
    input  logic                    [NUM_SCALES*ROWSEQ_W-1:0] \wm[1].sii_oldest ,
    input  logic                             [NUM_SCALES-1:0] \wm[1].haar_any ,
    input  logic                    [NUM_SCALES*ROWSEQ_W-1:0] \wm[1].haar_newest ,
    input  logic                    [NUM_SCALES*ROWSEQ_W-1:0] \wm[1].haar_oldest ,
    input  logic           [NUM_SCALES*(LINE_PERIOD_W+3)-1:0] \wm[1].haar_age ,
    input  logic                           [NUM_SCALES*4-1:0] \wm[1].fbase_valid ,
    input  logic                  [NUM_SCALES*4*ROWSEQ_W-1:0] \wm[1].fbase ,
    input  logic                           [NUM_SCALES*4-1:0] \wm[1].closed ,
    input  logic                  [NUM_SCALES*4*ROWSEQ_W-1:0] \wm[1].last_seq ,
    output logic                                              \disp[0].valid ,
    output logic                      [$bits(bs_point_t)-1:0] \disp[0].point ,
    output logic                                              \disp[0].upright ,
    output logic                                 [SLOT_W-1:0] \disp[0].slot ,
    input  logic                                              \disp[0].ready ,
    input  logic                                              \disp[0].sii_done ,
    input  logic                               [STREAM_W-1:0] \disp[0].sii_stream ,
    input  logic                                [SCALE_W-1:0] \disp[0].sii_scale ,
    input  logic                                              \disp[0].haar_done ,
    input  logic                               [STREAM_W-1:0] \disp[0].haar_stream ,
    input  logic                                [SCALE_W-1:0] \disp[0].haar_scale ,
    input  logic                                              \disp[0].busy ,
    input  logic                                              \disp[0].abort_valid ,
    input  logic                                 [SLOT_W-1:0] \disp[0].abort_slot ,
`ifdef BS_GATE_ENGINES3
    output logic                                              \disp[1].valid ,
    output logic                      [$bits(bs_point_t)-1:0] \disp[1].point ,
    output logic                                              \disp[1].upright ,
    output logic                                 [SLOT_W-1:0] \disp[1].slot ,
    input  logic                                              \disp[1].ready ,
    input  logic                                              \disp[1].sii_done ,
    input  logic                               [STREAM_W-1:0] \disp[1].sii_stream ,
    input  logic                                [SCALE_W-1:0] \disp[1].sii_scale ,
    input  logic                                              \disp[1].haar_done ,
    input  logic                               [STREAM_W-1:0] \disp[1].haar_stream ,
    input  logic                                [SCALE_W-1:0] \disp[1].haar_scale ,
    input  logic                                              \disp[1].busy ,
    input  logic                                              \disp[1].abort_valid ,
    input  logic                                 [SLOT_W-1:0] \disp[1].abort_slot ,
    output logic                                              \disp[2].valid ,
    output logic                      [$bits(bs_point_t)-1:0] \disp[2].point ,
    output logic                                              \disp[2].upright ,
    output logic                                 [SLOT_W-1:0] \disp[2].slot ,
    input  logic                                              \disp[2].ready ,
    input  logic                                              \disp[2].sii_done ,
    input  logic                               [STREAM_W-1:0] \disp[2].sii_stream ,
    input  logic                                [SCALE_W-1:0] \disp[2].sii_scale ,
    input  logic                                              \disp[2].haar_done ,
    input  logic                               [STREAM_W-1:0] \disp[2].haar_stream ,
    input  logic                                [SCALE_W-1:0] \disp[2].haar_scale ,
    input  logic                                              \disp[2].busy ,
    input  logic                                              \disp[2].abort_valid ,
    input  logic                                 [SLOT_W-1:0] \disp[2].abort_slot ,
`endif
    input  logic                            [MAX_ENGINES-1:0] \credit.release_valid ,
    input  logic                     [MAX_ENGINES*SLOT_W-1:0] \credit.release_slot ,
    input  logic             [MAX_STREAMS*(RING_IDX_W+1)-1:0] \credit.ring_fill ,
    input  logic                            [MAX_STREAMS-1:0] \credit.out_halted ,
    output logic                 [MAX_STREAMS*NUM_SCALES-1:0] \claim.valid ,
    output logic        [MAX_STREAMS*NUM_SCALES*ENGINE_W-1:0] \claim.owner ,
    input  bs_resolve_t                       [NUM_ENGINES-1:0] eng_resolve,
    input  bs_resolve_t                                       wr_resolve,
    input  logic                                        [1:0] match_busy,
    output bs_resolve_t                                 [1:0] resolve,
    output logic                           [1:0][EPOCH_W-1:0] out_epoch,
    output logic                                        [1:0] frame_done,
    output logic                            [1:0][FTAG_W-1:0] frame_done_tag,
    output logic                                              idle
);
  localparam int POINT_W = $bits(bs_point_t);

  bs_q_if q[2] ();
  bs_wm_if wm[2] ();
  bs_disp_if disp[NUM_ENGINES] ();
  bs_credit_if credit ();
  bs_claim_if claim ();

  // Stream 0
  assign q[0].head_valid = \q[0].head_valid ;
  assign q[0].admit = \q[0].admit ;
  assign q[0].admit_frame = \q[0].admit_frame ;
  assign q[0].admit_epoch = \q[0].admit_epoch ;
  assign q[0].eof = \q[0].eof ;
  assign q[0].eof_frame = \q[0].eof_frame ;
  assign q[0].sof = \q[0].sof ;
  assign q[0].sof_frame = \q[0].sof_frame ;
  assign q[0].sof_epoch = \q[0].sof_epoch ;
  assign \q[0].pop = q[0].pop;
  for (genvar s = 0; s < NUM_SCALES; s++) begin : g_head_0
    assign q[0].head[s] = \q[0].head [(NUM_SCALES-1-s)*POINT_W+:POINT_W];
  end
  assign wm[0].sii_any = \wm[0].sii_any ;
  assign wm[0].sii_newest = \wm[0].sii_newest ;
  assign wm[0].sii_oldest = \wm[0].sii_oldest ;
  assign wm[0].haar_any = \wm[0].haar_any ;
  assign wm[0].haar_newest = \wm[0].haar_newest ;
  assign wm[0].haar_oldest = \wm[0].haar_oldest ;
  assign wm[0].haar_age = \wm[0].haar_age ;
  assign wm[0].fbase_valid = \wm[0].fbase_valid ;
  assign wm[0].fbase = \wm[0].fbase ;
  assign wm[0].closed = \wm[0].closed ;
  assign wm[0].last_seq = \wm[0].last_seq ;

  // Stream 1
  assign q[1].head_valid = \q[1].head_valid ;
  assign q[1].admit = \q[1].admit ;
  assign q[1].admit_frame = \q[1].admit_frame ;
  assign q[1].admit_epoch = \q[1].admit_epoch ;
  assign q[1].eof = \q[1].eof ;
  assign q[1].eof_frame = \q[1].eof_frame ;
  assign q[1].sof = \q[1].sof ;
  assign q[1].sof_frame = \q[1].sof_frame ;
  assign q[1].sof_epoch = \q[1].sof_epoch ;
  assign \q[1].pop = q[1].pop;
  for (genvar s = 0; s < NUM_SCALES; s++) begin : g_head_1
    assign q[1].head[s] = \q[1].head [(NUM_SCALES-1-s)*POINT_W+:POINT_W];
  end
  assign wm[1].sii_any = \wm[1].sii_any ;
  assign wm[1].sii_newest = \wm[1].sii_newest ;
  assign wm[1].sii_oldest = \wm[1].sii_oldest ;
  assign wm[1].haar_any = \wm[1].haar_any ;
  assign wm[1].haar_newest = \wm[1].haar_newest ;
  assign wm[1].haar_oldest = \wm[1].haar_oldest ;
  assign wm[1].haar_age = \wm[1].haar_age ;
  assign wm[1].fbase_valid = \wm[1].fbase_valid ;
  assign wm[1].fbase = \wm[1].fbase ;
  assign wm[1].closed = \wm[1].closed ;
  assign wm[1].last_seq = \wm[1].last_seq ;

  // Engine 0
  assign \disp[0].valid = disp[0].valid;
  assign \disp[0].point = disp[0].point;
  assign \disp[0].upright = disp[0].upright;
  assign \disp[0].slot = disp[0].slot;
  assign disp[0].ready = \disp[0].ready ;
  assign disp[0].sii_done = \disp[0].sii_done ;
  assign disp[0].sii_stream = \disp[0].sii_stream ;
  assign disp[0].sii_scale = \disp[0].sii_scale ;
  assign disp[0].haar_done = \disp[0].haar_done ;
  assign disp[0].haar_stream = \disp[0].haar_stream ;
  assign disp[0].haar_scale = \disp[0].haar_scale ;
  assign disp[0].busy = \disp[0].busy ;
  assign disp[0].abort_valid = \disp[0].abort_valid ;
  assign disp[0].abort_slot = \disp[0].abort_slot ;

`ifdef BS_GATE_ENGINES3
  // Engine 1
  assign \disp[1].valid = disp[1].valid;
  assign \disp[1].point = disp[1].point;
  assign \disp[1].upright = disp[1].upright;
  assign \disp[1].slot = disp[1].slot;
  assign disp[1].ready = \disp[1].ready ;
  assign disp[1].sii_done = \disp[1].sii_done ;
  assign disp[1].sii_stream = \disp[1].sii_stream ;
  assign disp[1].sii_scale = \disp[1].sii_scale ;
  assign disp[1].haar_done = \disp[1].haar_done ;
  assign disp[1].haar_stream = \disp[1].haar_stream ;
  assign disp[1].haar_scale = \disp[1].haar_scale ;
  assign disp[1].busy = \disp[1].busy ;
  assign disp[1].abort_valid = \disp[1].abort_valid ;
  assign disp[1].abort_slot = \disp[1].abort_slot ;

  // Engine 2
  assign \disp[2].valid = disp[2].valid;
  assign \disp[2].point = disp[2].point;
  assign \disp[2].upright = disp[2].upright;
  assign \disp[2].slot = disp[2].slot;
  assign disp[2].ready = \disp[2].ready ;
  assign disp[2].sii_done = \disp[2].sii_done ;
  assign disp[2].sii_stream = \disp[2].sii_stream ;
  assign disp[2].sii_scale = \disp[2].sii_scale ;
  assign disp[2].haar_done = \disp[2].haar_done ;
  assign disp[2].haar_stream = \disp[2].haar_stream ;
  assign disp[2].haar_scale = \disp[2].haar_scale ;
  assign disp[2].busy = \disp[2].busy ;
  assign disp[2].abort_valid = \disp[2].abort_valid ;
  assign disp[2].abort_slot = \disp[2].abort_slot ;

`endif

  assign credit.release_valid = \credit.release_valid ;
  assign credit.release_slot = \credit.release_slot ;
  assign credit.ring_fill = \credit.ring_fill ;
  assign credit.out_halted = \credit.out_halted ;
  assign \claim.valid = claim.valid;
  assign \claim.owner = claim.owner;

  bs_sched #(
      .NUM_STREAMS(2),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .halt          (halt),
      .q             (q),
      .wm            (wm),
      .disp          (disp),
      .credit        (credit),
      .claim         (claim),
      .eng_resolve   (eng_resolve),
      .wr_resolve    (wr_resolve),
      .match_busy    (match_busy),
      .resolve       (resolve),
      .out_epoch     (out_epoch),
      .frame_done    (frame_done),
      .frame_done_tag(frame_done_tag),
      .idle          (idle)
  );

endmodule
