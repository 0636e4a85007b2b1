// bs_sri of the layout build (2 streams, 1 engine) with its interface ports flattened
// under the names the netlist gives them, and the interfaces' default data widths
module bs_sri_flat
  import bs_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic          [MAX_STREAMS*NUM_SCALES-1:0] \claim.valid ,
    input  logic [MAX_STREAMS*NUM_SCALES*ENGINE_W-1:0] \claim.owner ,
    input  logic                                       \ori_lane[0].req_valid ,
    input  logic                        [STREAM_W-1:0] \ori_lane[0].req_stream ,
    input  logic                         [SCALE_W-1:0] \ori_lane[0].req_scale ,
    input  logic                          [FTAG_W-1:0] \ori_lane[0].req_frame ,
    input  logic                     [SMP_COORD_W-1:0] \ori_lane[0].req_u ,
    input  logic                     [SMP_COORD_W-1:0] \ori_lane[0].req_v ,
    input  logic                                       \ori_lane[0].req_last ,
    output logic                                       \ori_lane[0].rsp_valid ,
    output logic                                       \ori_lane[0].rsp_ok ,
    output logic                                       \ori_lane[0].rsp_last ,
    output logic                       [2*HAARI_W-1:0] \ori_lane[0].rsp_data ,
    input  logic                                       \desc_lane[0].req_valid ,
    input  logic                        [STREAM_W-1:0] \desc_lane[0].req_stream ,
    input  logic                         [SCALE_W-1:0] \desc_lane[0].req_scale ,
    input  logic                          [FTAG_W-1:0] \desc_lane[0].req_frame ,
    input  logic                     [SMP_COORD_W-1:0] \desc_lane[0].req_u ,
    input  logic                     [SMP_COORD_W-1:0] \desc_lane[0].req_v ,
    input  logic                                       \desc_lane[0].req_last ,
    output logic                                       \desc_lane[0].rsp_valid ,
    output logic                                       \desc_lane[0].rsp_ok ,
    output logic                                       \desc_lane[0].rsp_last ,
    output logic                       [2*HAARI_W-1:0] \desc_lane[0].rsp_data ,
    output logic                                       \sii_rd[0].req_valid ,
    output logic                          [FTAG_W-1:0] \sii_rd[0].req_frame ,
    output logic                                [11:0] \sii_rd[0].req_row ,
    output logic                                [11:0] \sii_rd[0].req_col ,
    input  logic                                       \sii_rd[0].rsp_valid ,
    input  logic                                 [1:0] \sii_rd[0].rsp_row_ok ,
    input  logic                         [4*SII_W-1:0] \sii_rd[0].rsp_data ,
    output logic                                       \sii_rd[1].req_valid ,
    output logic                          [FTAG_W-1:0] \sii_rd[1].req_frame ,
    output logic                                [11:0] \sii_rd[1].req_row ,
    output logic                                [11:0] \sii_rd[1].req_col ,
    input  logic                                       \sii_rd[1].rsp_valid ,
    input  logic                                 [1:0] \sii_rd[1].rsp_row_ok ,
    input  logic                         [4*SII_W-1:0] \sii_rd[1].rsp_data ,
    output logic                                       \sii_rd[2].req_valid ,
    output logic                          [FTAG_W-1:0] \sii_rd[2].req_frame ,
    output logic                                [11:0] \sii_rd[2].req_row ,
    output logic                                [11:0] \sii_rd[2].req_col ,
    input  logic                                       \sii_rd[2].rsp_valid ,
    input  logic                                 [1:0] \sii_rd[2].rsp_row_ok ,
    input  logic                         [4*SII_W-1:0] \sii_rd[2].rsp_data ,
    output logic                                       \sii_rd[3].req_valid ,
    output logic                          [FTAG_W-1:0] \sii_rd[3].req_frame ,
    output logic                                [11:0] \sii_rd[3].req_row ,
    output logic                                [11:0] \sii_rd[3].req_col ,
    input  logic                                       \sii_rd[3].rsp_valid ,
    input  logic                                 [1:0] \sii_rd[3].rsp_row_ok ,
    input  logic                         [4*SII_W-1:0] \sii_rd[3].rsp_data ,
    output logic                                       \sii_rd[4].req_valid ,
    output logic                          [FTAG_W-1:0] \sii_rd[4].req_frame ,
    output logic                                [11:0] \sii_rd[4].req_row ,
    output logic                                [11:0] \sii_rd[4].req_col ,
    input  logic                                       \sii_rd[4].rsp_valid ,
    input  logic                                 [1:0] \sii_rd[4].rsp_row_ok ,
    input  logic                         [4*SII_W-1:0] \sii_rd[4].rsp_data ,
    output logic                                       \sii_rd[5].req_valid ,
    output logic                          [FTAG_W-1:0] \sii_rd[5].req_frame ,
    output logic                                [11:0] \sii_rd[5].req_row ,
    output logic                                [11:0] \sii_rd[5].req_col ,
    input  logic                                       \sii_rd[5].rsp_valid ,
    input  logic                                 [1:0] \sii_rd[5].rsp_row_ok ,
    input  logic                         [4*SII_W-1:0] \sii_rd[5].rsp_data ,
    output logic                                       \sii_rd[6].req_valid ,
    output logic                          [FTAG_W-1:0] \sii_rd[6].req_frame ,
    output logic                                [11:0] \sii_rd[6].req_row ,
    output logic                                [11:0] \sii_rd[6].req_col ,
    input  logic                                       \sii_rd[6].rsp_valid ,
    input  logic                                 [1:0] \sii_rd[6].rsp_row_ok ,
    input  logic                         [4*SII_W-1:0] \sii_rd[6].rsp_data ,
    output logic                                       \sii_rd[7].req_valid ,
    output logic                          [FTAG_W-1:0] \sii_rd[7].req_frame ,
    output logic                                [11:0] \sii_rd[7].req_row ,
    output logic                                [11:0] \sii_rd[7].req_col ,
    input  logic                                       \sii_rd[7].rsp_valid ,
    input  logic                                 [1:0] \sii_rd[7].rsp_row_ok ,
    input  logic                         [4*SII_W-1:0] \sii_rd[7].rsp_data ,
    output logic                                       \haar_rd[0].req_valid ,
    output logic                          [FTAG_W-1:0] \haar_rd[0].req_frame ,
    output logic                                [11:0] \haar_rd[0].req_row ,
    output logic                                [11:0] \haar_rd[0].req_col ,
    input  logic                                       \haar_rd[0].rsp_valid ,
    input  logic                                 [1:0] \haar_rd[0].rsp_row_ok ,
    input  logic                         [4*SII_W-1:0] \haar_rd[0].rsp_data ,
    output logic                                       \haar_rd[1].req_valid ,
    output logic                          [FTAG_W-1:0] \haar_rd[1].req_frame ,
    output logic                                [11:0] \haar_rd[1].req_row ,
    output logic                                [11:0] \haar_rd[1].req_col ,
    input  logic                                       \haar_rd[1].rsp_valid ,
    input  logic                                 [1:0] \haar_rd[1].rsp_row_ok ,
    input  logic                         [4*SII_W-1:0] \haar_rd[1].rsp_data ,
    output logic                                       \haar_rd[2].req_valid ,
    output logic                          [FTAG_W-1:0] \haar_rd[2].req_frame ,
    output logic                                [11:0] \haar_rd[2].req_row ,
    output logic                                [11:0] \haar_rd[2].req_col ,
    input  logic                                       \haar_rd[2].rsp_valid ,
    input  logic                                 [1:0] \haar_rd[2].rsp_row_ok ,
    input  logic                         [4*SII_W-1:0] \haar_rd[2].rsp_data ,
    output logic                                       \haar_rd[3].req_valid ,
    output logic                          [FTAG_W-1:0] \haar_rd[3].req_frame ,
    output logic                                [11:0] \haar_rd[3].req_row ,
    output logic                                [11:0] \haar_rd[3].req_col ,
    input  logic                                       \haar_rd[3].rsp_valid ,
    input  logic                                 [1:0] \haar_rd[3].rsp_row_ok ,
    input  logic                         [4*SII_W-1:0] \haar_rd[3].rsp_data ,
    output logic                                       \haar_rd[4].req_valid ,
    output logic                          [FTAG_W-1:0] \haar_rd[4].req_frame ,
    output logic                                [11:0] \haar_rd[4].req_row ,
    output logic                                [11:0] \haar_rd[4].req_col ,
    input  logic                                       \haar_rd[4].rsp_valid ,
    input  logic                                 [1:0] \haar_rd[4].rsp_row_ok ,
    input  logic                         [4*SII_W-1:0] \haar_rd[4].rsp_data ,
    output logic                                       \haar_rd[5].req_valid ,
    output logic                          [FTAG_W-1:0] \haar_rd[5].req_frame ,
    output logic                                [11:0] \haar_rd[5].req_row ,
    output logic                                [11:0] \haar_rd[5].req_col ,
    input  logic                                       \haar_rd[5].rsp_valid ,
    input  logic                                 [1:0] \haar_rd[5].rsp_row_ok ,
    input  logic                         [4*SII_W-1:0] \haar_rd[5].rsp_data ,
    output logic                                       \haar_rd[6].req_valid ,
    output logic                          [FTAG_W-1:0] \haar_rd[6].req_frame ,
    output logic                                [11:0] \haar_rd[6].req_row ,
    output logic                                [11:0] \haar_rd[6].req_col ,
    input  logic                                       \haar_rd[6].rsp_valid ,
    input  logic                                 [1:0] \haar_rd[6].rsp_row_ok ,
    input  logic                         [4*SII_W-1:0] \haar_rd[6].rsp_data ,
    output logic                                       \haar_rd[7].req_valid ,
    output logic                          [FTAG_W-1:0] \haar_rd[7].req_frame ,
    output logic                                [11:0] \haar_rd[7].req_row ,
    output logic                                [11:0] \haar_rd[7].req_col ,
    input  logic                                       \haar_rd[7].rsp_valid ,
    input  logic                                 [1:0] \haar_rd[7].rsp_row_ok ,
    input  logic                         [4*SII_W-1:0] \haar_rd[7].rsp_data 
);

  bs_claim_if claim ();
  bs_smp_if ori_lane[1] ();
  bs_smp_if desc_lane[1] ();
  bs_srd_if sii_rd[8] ();
  bs_srd_if haar_rd[8] ();

  assign claim.valid = \claim.valid ;
  assign claim.owner = \claim.owner ;
  assign ori_lane[0].req_valid = \ori_lane[0].req_valid ;
  assign ori_lane[0].req_stream = \ori_lane[0].req_stream ;
  assign ori_lane[0].req_scale = \ori_lane[0].req_scale ;
  assign ori_lane[0].req_frame = \ori_lane[0].req_frame ;
  assign ori_lane[0].req_u = \ori_lane[0].req_u ;
  assign ori_lane[0].req_v = \ori_lane[0].req_v ;
  assign ori_lane[0].req_last = \ori_lane[0].req_last ;
  assign \ori_lane[0].rsp_valid = ori_lane[0].rsp_valid;
  assign \ori_lane[0].rsp_ok = ori_lane[0].rsp_ok;
  assign \ori_lane[0].rsp_last = ori_lane[0].rsp_last;
  assign \ori_lane[0].rsp_data = ori_lane[0].rsp_data;
  assign desc_lane[0].req_valid = \desc_lane[0].req_valid ;
  assign desc_lane[0].req_stream = \desc_lane[0].req_stream ;
  assign desc_lane[0].req_scale = \desc_lane[0].req_scale ;
  assign desc_lane[0].req_frame = \desc_lane[0].req_frame ;
  assign desc_lane[0].req_u = \desc_lane[0].req_u ;
  assign desc_lane[0].req_v = \desc_lane[0].req_v ;
  assign desc_lane[0].req_last = \desc_lane[0].req_last ;
  assign \desc_lane[0].rsp_valid = desc_lane[0].rsp_valid;
  assign \desc_lane[0].rsp_ok = desc_lane[0].rsp_ok;
  assign \desc_lane[0].rsp_last = desc_lane[0].rsp_last;
  assign \desc_lane[0].rsp_data = desc_lane[0].rsp_data;
  assign \sii_rd[0].req_valid = sii_rd[0].req_valid;
  assign \sii_rd[0].req_frame = sii_rd[0].req_frame;
  assign \sii_rd[0].req_row = sii_rd[0].req_row;
  assign \sii_rd[0].req_col = sii_rd[0].req_col;
  assign sii_rd[0].rsp_valid = \sii_rd[0].rsp_valid ;
  assign sii_rd[0].rsp_row_ok = \sii_rd[0].rsp_row_ok ;
  assign sii_rd[0].rsp_data = \sii_rd[0].rsp_data ;
  assign \sii_rd[1].req_valid = sii_rd[1].req_valid;
  assign \sii_rd[1].req_frame = sii_rd[1].req_frame;
  assign \sii_rd[1].req_row = sii_rd[1].req_row;
  assign \sii_rd[1].req_col = sii_rd[1].req_col;
  assign sii_rd[1].rsp_valid = \sii_rd[1].rsp_valid ;
  assign sii_rd[1].rsp_row_ok = \sii_rd[1].rsp_row_ok ;
  assign sii_rd[1].rsp_data = \sii_rd[1].rsp_data ;
  assign \sii_rd[2].req_valid = sii_rd[2].req_valid;
  assign \sii_rd[2].req_frame = sii_rd[2].req_frame;
  assign \sii_rd[2].req_row = sii_rd[2].req_row;
  assign \sii_rd[2].req_col = sii_rd[2].req_col;
  assign sii_rd[2].rsp_valid = \sii_rd[2].rsp_valid ;
  assign sii_rd[2].rsp_row_ok = \sii_rd[2].rsp_row_ok ;
  assign sii_rd[2].rsp_data = \sii_rd[2].rsp_data ;
  assign \sii_rd[3].req_valid = sii_rd[3].req_valid;
  assign \sii_rd[3].req_frame = sii_rd[3].req_frame;
  assign \sii_rd[3].req_row = sii_rd[3].req_row;
  assign \sii_rd[3].req_col = sii_rd[3].req_col;
  assign sii_rd[3].rsp_valid = \sii_rd[3].rsp_valid ;
  assign sii_rd[3].rsp_row_ok = \sii_rd[3].rsp_row_ok ;
  assign sii_rd[3].rsp_data = \sii_rd[3].rsp_data ;
  assign \sii_rd[4].req_valid = sii_rd[4].req_valid;
  assign \sii_rd[4].req_frame = sii_rd[4].req_frame;
  assign \sii_rd[4].req_row = sii_rd[4].req_row;
  assign \sii_rd[4].req_col = sii_rd[4].req_col;
  assign sii_rd[4].rsp_valid = \sii_rd[4].rsp_valid ;
  assign sii_rd[4].rsp_row_ok = \sii_rd[4].rsp_row_ok ;
  assign sii_rd[4].rsp_data = \sii_rd[4].rsp_data ;
  assign \sii_rd[5].req_valid = sii_rd[5].req_valid;
  assign \sii_rd[5].req_frame = sii_rd[5].req_frame;
  assign \sii_rd[5].req_row = sii_rd[5].req_row;
  assign \sii_rd[5].req_col = sii_rd[5].req_col;
  assign sii_rd[5].rsp_valid = \sii_rd[5].rsp_valid ;
  assign sii_rd[5].rsp_row_ok = \sii_rd[5].rsp_row_ok ;
  assign sii_rd[5].rsp_data = \sii_rd[5].rsp_data ;
  assign \sii_rd[6].req_valid = sii_rd[6].req_valid;
  assign \sii_rd[6].req_frame = sii_rd[6].req_frame;
  assign \sii_rd[6].req_row = sii_rd[6].req_row;
  assign \sii_rd[6].req_col = sii_rd[6].req_col;
  assign sii_rd[6].rsp_valid = \sii_rd[6].rsp_valid ;
  assign sii_rd[6].rsp_row_ok = \sii_rd[6].rsp_row_ok ;
  assign sii_rd[6].rsp_data = \sii_rd[6].rsp_data ;
  assign \sii_rd[7].req_valid = sii_rd[7].req_valid;
  assign \sii_rd[7].req_frame = sii_rd[7].req_frame;
  assign \sii_rd[7].req_row = sii_rd[7].req_row;
  assign \sii_rd[7].req_col = sii_rd[7].req_col;
  assign sii_rd[7].rsp_valid = \sii_rd[7].rsp_valid ;
  assign sii_rd[7].rsp_row_ok = \sii_rd[7].rsp_row_ok ;
  assign sii_rd[7].rsp_data = \sii_rd[7].rsp_data ;
  assign \haar_rd[0].req_valid = haar_rd[0].req_valid;
  assign \haar_rd[0].req_frame = haar_rd[0].req_frame;
  assign \haar_rd[0].req_row = haar_rd[0].req_row;
  assign \haar_rd[0].req_col = haar_rd[0].req_col;
  assign haar_rd[0].rsp_valid = \haar_rd[0].rsp_valid ;
  assign haar_rd[0].rsp_row_ok = \haar_rd[0].rsp_row_ok ;
  assign haar_rd[0].rsp_data = \haar_rd[0].rsp_data ;
  assign \haar_rd[1].req_valid = haar_rd[1].req_valid;
  assign \haar_rd[1].req_frame = haar_rd[1].req_frame;
  assign \haar_rd[1].req_row = haar_rd[1].req_row;
  assign \haar_rd[1].req_col = haar_rd[1].req_col;
  assign haar_rd[1].rsp_valid = \haar_rd[1].rsp_valid ;
  assign haar_rd[1].rsp_row_ok = \haar_rd[1].rsp_row_ok ;
  assign haar_rd[1].rsp_data = \haar_rd[1].rsp_data ;
  assign \haar_rd[2].req_valid = haar_rd[2].req_valid;
  assign \haar_rd[2].req_frame = haar_rd[2].req_frame;
  assign \haar_rd[2].req_row = haar_rd[2].req_row;
  assign \haar_rd[2].req_col = haar_rd[2].req_col;
  assign haar_rd[2].rsp_valid = \haar_rd[2].rsp_valid ;
  assign haar_rd[2].rsp_row_ok = \haar_rd[2].rsp_row_ok ;
  assign haar_rd[2].rsp_data = \haar_rd[2].rsp_data ;
  assign \haar_rd[3].req_valid = haar_rd[3].req_valid;
  assign \haar_rd[3].req_frame = haar_rd[3].req_frame;
  assign \haar_rd[3].req_row = haar_rd[3].req_row;
  assign \haar_rd[3].req_col = haar_rd[3].req_col;
  assign haar_rd[3].rsp_valid = \haar_rd[3].rsp_valid ;
  assign haar_rd[3].rsp_row_ok = \haar_rd[3].rsp_row_ok ;
  assign haar_rd[3].rsp_data = \haar_rd[3].rsp_data ;
  assign \haar_rd[4].req_valid = haar_rd[4].req_valid;
  assign \haar_rd[4].req_frame = haar_rd[4].req_frame;
  assign \haar_rd[4].req_row = haar_rd[4].req_row;
  assign \haar_rd[4].req_col = haar_rd[4].req_col;
  assign haar_rd[4].rsp_valid = \haar_rd[4].rsp_valid ;
  assign haar_rd[4].rsp_row_ok = \haar_rd[4].rsp_row_ok ;
  assign haar_rd[4].rsp_data = \haar_rd[4].rsp_data ;
  assign \haar_rd[5].req_valid = haar_rd[5].req_valid;
  assign \haar_rd[5].req_frame = haar_rd[5].req_frame;
  assign \haar_rd[5].req_row = haar_rd[5].req_row;
  assign \haar_rd[5].req_col = haar_rd[5].req_col;
  assign haar_rd[5].rsp_valid = \haar_rd[5].rsp_valid ;
  assign haar_rd[5].rsp_row_ok = \haar_rd[5].rsp_row_ok ;
  assign haar_rd[5].rsp_data = \haar_rd[5].rsp_data ;
  assign \haar_rd[6].req_valid = haar_rd[6].req_valid;
  assign \haar_rd[6].req_frame = haar_rd[6].req_frame;
  assign \haar_rd[6].req_row = haar_rd[6].req_row;
  assign \haar_rd[6].req_col = haar_rd[6].req_col;
  assign haar_rd[6].rsp_valid = \haar_rd[6].rsp_valid ;
  assign haar_rd[6].rsp_row_ok = \haar_rd[6].rsp_row_ok ;
  assign haar_rd[6].rsp_data = \haar_rd[6].rsp_data ;
  assign \haar_rd[7].req_valid = haar_rd[7].req_valid;
  assign \haar_rd[7].req_frame = haar_rd[7].req_frame;
  assign \haar_rd[7].req_row = haar_rd[7].req_row;
  assign \haar_rd[7].req_col = haar_rd[7].req_col;
  assign haar_rd[7].rsp_valid = \haar_rd[7].rsp_valid ;
  assign haar_rd[7].rsp_row_ok = \haar_rd[7].rsp_row_ok ;
  assign haar_rd[7].rsp_data = \haar_rd[7].rsp_data ;

  bs_sri #(
      .NUM_STREAMS(2),
      .NUM_ENGINES(1)
  ) u_sri (
      .clk      (clk),
      .rst_n    (rst_n),
      .claim    (claim),
      .ori_lane (ori_lane),
      .desc_lane(desc_lane),
      .sii_rd   (sii_rd),
      .haar_rd  (haar_rd)
  );

endmodule
