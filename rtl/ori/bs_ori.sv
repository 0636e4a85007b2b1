module bs_ori
  import bs_pkg::*;
#(
    parameter int ENGINE_ID = 0
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                start_valid,
    input  bs_point_t           start_point,
    input  logic                start_upright,
    input  logic [  SLOT_W-1:0] start_slot,
    output logic                start_ready,
    bs_smp_if.eng               lane,
    bs_ori_if.src               ori_o,
    output logic                sii_done,
    output logic [STREAM_W-1:0] sii_stream,
    output logic [ SCALE_W-1:0] sii_scale,
    output logic                busy
);
  assign start_ready = 1'b0;
  assign lane.req_valid = 1'b0;
  assign lane.req_stream = '0;
  assign lane.req_scale = '0;
  assign lane.req_frame = '0;
  assign lane.req_u = '0;
  assign lane.req_v = '0;
  assign lane.req_last = 1'b0;
  assign ori_o.valid = 1'b0;
  assign ori_o.point = '0;
  assign ori_o.slot = '0;
  assign ori_o.upright = 1'b0;
  assign ori_o.lost = 1'b0;
  assign ori_o.angle = '0;
  assign ori_o.cos_a = '0;
  assign ori_o.sin_a = '0;
  assign sii_done = 1'b0;
  assign sii_stream = '0;
  assign sii_scale = '0;
  assign busy = 1'b0;
endmodule
