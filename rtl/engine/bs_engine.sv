// One engine: orientation, descriptor and normalization of dispatched points. Without
// orientation units the dispatched point waits in a one-entry register and enters the
// descriptor unit upright.
module bs_engine
  import bs_pkg::*;
  import bs_desc_pkg::*;
#(
    parameter int ENGINE_ID = 0,
    parameter bit ORIENT_EN = 1'b1
) (
    input  logic          clk,
    input  logic          rst_n,
           bs_disp_if.eng disp,
           bs_smp_if.eng  ori_lane,
           bs_smp_if.eng  desc_lane,
           bs_rec_if.src  rec,
    output bs_resolve_t   resolve,
    output logic          busy
);
  bs_ori_if ori_if ();
  bs_vec_if vec_if ();

  logic ori_busy;
  logic desc_busy;
  logic norm_busy;

  if (ORIENT_EN) begin : g_ori
    bs_ori #(
        .ENGINE_ID(ENGINE_ID)
    ) u_ori (
        .clk          (clk),
        .rst_n        (rst_n),
        .start_valid  (disp.valid),
        .start_point  (disp.point),
        .start_upright(disp.upright),
        .start_slot   (disp.slot),
        .start_ready  (disp.ready),
        .lane         (ori_lane),
        .ori_o        (ori_if),
        .sii_done     (disp.sii_done),
        .sii_stream   (disp.sii_stream),
        .sii_scale    (disp.sii_scale),
        .busy         (ori_busy)
    );
  end else begin : g_upright
    logic                   held;
    bs_point_t              held_point;
    logic      [SLOT_W-1:0] held_slot;

    always_ff @(posedge clk) begin
      if (!rst_n) held <= 1'b0;
      else if (disp.valid && disp.ready) held <= 1'b1;
      else if (held && ori_if.ready) held <= 1'b0;
    end

    always_ff @(posedge clk) begin
      if (disp.valid && disp.ready) begin
        held_point <= disp.point;
        held_slot  <= disp.slot;
      end
    end

    assign disp.ready = rst_n && !held;
    assign disp.sii_done = 1'b0;
    assign disp.sii_stream = '0;
    assign disp.sii_scale = '0;

    assign ori_if.valid = held;
    assign ori_if.point = held_point;
    assign ori_if.slot = held_slot;
    assign ori_if.upright = 1'b1;
    assign ori_if.lost = 1'b0;
    assign ori_if.angle = '0;
    assign ori_if.cos_a = DESC_ONE;
    assign ori_if.sin_a = '0;

    // The orientation lane stays idle
    assign ori_lane.req_valid = 1'b0;
    assign ori_lane.req_stream = '0;
    assign ori_lane.req_scale = '0;
    assign ori_lane.req_frame = '0;
    assign ori_lane.req_u = '0;
    assign ori_lane.req_v = '0;
    assign ori_lane.req_last = 1'b0;

    assign ori_busy = held;
  end

  bs_desc #(
      .ENGINE_ID(ENGINE_ID)
  ) u_desc (
      .clk        (clk),
      .rst_n      (rst_n),
      .ori_i      (ori_if),
      .lane       (desc_lane),
      .vec        (vec_if),
      .haar_done  (disp.haar_done),
      .haar_stream(disp.haar_stream),
      .haar_scale (disp.haar_scale),
      .abort_valid(disp.abort_valid),
      .abort_slot (disp.abort_slot),
      .resolve    (resolve),
      .busy       (desc_busy)
  );

  bs_norm #(
      .ENGINE_ID(ENGINE_ID)
  ) u_norm (
      .clk  (clk),
      .rst_n(rst_n),
      .vec  (vec_if),
      .rec  (rec),
      .busy (norm_busy)
  );

  assign busy = ori_busy || desc_busy || norm_busy;
  assign disp.busy = busy;
endmodule
