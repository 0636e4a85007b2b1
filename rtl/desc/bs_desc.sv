module bs_desc
  import bs_pkg::*;
#(
    parameter int ENGINE_ID = 0
) (
    input  logic                clk,
    input  logic                rst_n,
    bs_ori_if.dst               ori_i,
    bs_smp_if.eng               lane,
    bs_vec_if.src               vec,
    output logic                haar_done,
    output logic [STREAM_W-1:0] haar_stream,
    output logic [ SCALE_W-1:0] haar_scale,
    output logic                abort_valid,
    output logic [  SLOT_W-1:0] abort_slot,
    output bs_resolve_t         resolve,
    output logic                busy
);
  assign ori_i.ready = 1'b0;
  assign lane.req_valid = 1'b0;
  assign lane.req_stream = '0;
  assign lane.req_scale = '0;
  assign lane.req_frame = '0;
  assign lane.req_u = '0;
  assign lane.req_v = '0;
  assign lane.req_last = 1'b0;
  assign vec.valid = 1'b0;
  assign vec.beat = '0;
  assign vec.sums = '0;
  assign vec.point = '0;
  assign vec.slot = '0;
  assign vec.upright = 1'b0;
  assign vec.angle = '0;
  assign haar_done = 1'b0;
  assign haar_stream = '0;
  assign haar_scale = '0;
  assign abort_valid = 1'b0;
  assign abort_slot = '0;
  assign resolve = '0;
  assign busy = 1'b0;
endmodule
