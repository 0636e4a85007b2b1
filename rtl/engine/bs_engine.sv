module bs_engine
  import bs_pkg::*;
#(
    parameter int ENGINE_ID = 0,
    parameter bit ORIENT_EN = 1'b1
) (
    input  logic        clk,
    input  logic        rst_n,
    bs_disp_if.eng      disp,
    bs_smp_if.eng       ori_lane,
    bs_smp_if.eng       desc_lane,
    bs_rec_if.src       rec,
    output bs_resolve_t resolve,
    output logic        busy
);
  assign disp.ready = 1'b0;
  assign disp.sii_done = 1'b0;
  assign disp.sii_stream = '0;
  assign disp.sii_scale = '0;
  assign disp.haar_done = 1'b0;
  assign disp.haar_stream = '0;
  assign disp.haar_scale = '0;
  assign disp.busy = 1'b0;
  assign disp.abort_valid = 1'b0;
  assign disp.abort_slot = '0;
  assign ori_lane.req_valid = 1'b0;
  assign ori_lane.req_stream = '0;
  assign ori_lane.req_scale = '0;
  assign ori_lane.req_frame = '0;
  assign ori_lane.req_u = '0;
  assign ori_lane.req_v = '0;
  assign ori_lane.req_last = 1'b0;
  assign desc_lane.req_valid = 1'b0;
  assign desc_lane.req_stream = '0;
  assign desc_lane.req_scale = '0;
  assign desc_lane.req_frame = '0;
  assign desc_lane.req_u = '0;
  assign desc_lane.req_v = '0;
  assign desc_lane.req_last = 1'b0;
  assign rec.valid = 1'b0;
  assign rec.beat = '0;
  assign rec.data = '0;
  assign rec.stream = '0;
  assign rec.frame = '0;
  assign rec.epoch = '0;
  assign rec.slot = '0;
  assign resolve = '0;
  assign busy = 1'b0;
endmodule
