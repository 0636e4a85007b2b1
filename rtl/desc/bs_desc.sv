// Descriptor unit of one engine. An oriented point is turned into 576 Haar lane reads on
// its rotated 24 x 24 grid, one per clock, and the responses are accumulated into the 64
// sums of its descriptor, which go to bs_norm in 16 beats. A point with a lost row is
// aborted: it makes no record, returns its slot and releases its claim exactly once.
module bs_desc
  import bs_pkg::*;
  import bs_desc_pkg::*;
  import bs_sri_pkg::SRI_LAT;
#(
    // Engine number, unused here but kept so that every engine unit takes the same parameters
    /* verilator lint_off UNUSEDPARAM */
    parameter int ENGINE_ID = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                        clk,
    input  logic                        rst_n,
           bs_ori_if.dst                ori_i,
           bs_smp_if.eng                lane,
           bs_vec_if.src                vec,
    output logic                        haar_done,
    output logic         [STREAM_W-1:0] haar_stream,
    output logic         [ SCALE_W-1:0] haar_scale,
    output logic                        abort_valid,
    output logic         [  SLOT_W-1:0] abort_slot,
    output bs_resolve_t                 resolve,
    output logic                        busy
);
  localparam int OUTSTANDING_W = 10;
  localparam logic [DESC_POS_W-1:0] POS_LAST = DESC_POS_W'(DESC_GRID - 1);
  localparam int LAST_RETURN = DESC_LAST_READ + SRI_LAT;

  // The dispatch deadline takes ENG_DESC_CYCLES_MAX as the descriptor's latency, so a build
  // whose last response comes later must not elaborate.
  if (LAST_RETURN > ENG_DESC_CYCLES_MAX) begin : g_latency_over_bound
    $error(
        "descriptor's last response at cycle %0d is over ENG_DESC_CYCLES_MAX = %0d",
        LAST_RETURN,
        ENG_DESC_CYCLES_MAX
    );
  end

  // Point context, as accepted, while its responses return, and after its last response
  typedef struct packed {
    bs_point_t                point;
    logic [SLOT_W-1:0]        slot;
    logic                     upright;
    logic [ANGLE_W-1:0]       angle;
    logic signed [TRIG_W-1:0] cos_a;
    logic signed [TRIG_W-1:0] sin_a;
  } desc_ctx_t;

  desc_ctx_t                                     accept_ctx;
  desc_ctx_t                                     req_ctx;
  desc_ctx_t                                     rsp_ctx;
  // The trigonometric fields of the last context are not needed after the last response
  /* verilator lint_off UNUSEDSIGNAL */
  desc_ctx_t                                     end_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                          addr_idle;
  logic                                          accept;
  logic                                          accept_lost;
  logic                                          accept_read;
  logic      [OUTSTANDING_W-1:0]                 outstanding;
  logic                                          rsp_take;
  logic      [   DESC_POS_W-1:0]                 rsp_row;
  logic      [   DESC_POS_W-1:0]                 rsp_col;
  logic                                          rsp_first;
  logic                                          rsp_last;
  logic                                          rsp_lost;
  logic                                          acc_last_add;
  logic                                          acc_busy;
  logic      [              3:0]                 vec_region;
  logic      [              3:0][DESC_SUM_W-1:0] vec_read;
  logic                                          vec_run;
  logic                                          done_pending;

  // Accept
  assign ori_i.ready = rst_n && addr_idle && (!ori_i.lost || (outstanding == '0));
  assign accept = ori_i.valid && ori_i.ready;
  assign accept_lost = accept && ori_i.lost;
  assign accept_read = accept && !ori_i.lost;

  always_comb begin
    accept_ctx.point = ori_i.point;
    accept_ctx.slot = ori_i.slot;
    accept_ctx.upright = ori_i.upright;
    accept_ctx.angle = ori_i.upright ? '0 : ori_i.angle;
    accept_ctx.cos_a = ori_i.upright ? DESC_ONE : ori_i.cos_a;
    accept_ctx.sin_a = ori_i.upright ? '0 : ori_i.sin_a;
  end

  always_ff @(posedge clk) begin
    if (accept_read) req_ctx <= accept_ctx;
  end

  // Reads
  bs_desc_addr u_addr (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (accept_read),
      .start_x    (accept_ctx.point.x),
      .start_y    (accept_ctx.point.y),
      .start_scale(accept_ctx.point.scale),
      .start_cos  (accept_ctx.cos_a),
      .start_sin  (accept_ctx.sin_a),
      .idle       (addr_idle),
      .req_valid  (lane.req_valid),
      .req_u      (lane.req_u),
      .req_v      (lane.req_v),
      .req_last   (lane.req_last)
  );

  assign lane.req_stream = req_ctx.point.stream;
  assign lane.req_scale = req_ctx.point.scale;
  assign lane.req_frame = req_ctx.point.frame;

  // Responses. A response with no read outstanding cannot belong to a point of ours.
  assign rsp_take = lane.rsp_valid && (outstanding != '0);
  assign rsp_first = (rsp_row == '0) && (rsp_col == '0);
  assign rsp_last = (rsp_row == POS_LAST) && (rsp_col == POS_LAST);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      rsp_row <= '0;
      rsp_col <= '0;
      rsp_lost <= 1'b0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(lane.req_valid) - OUTSTANDING_W'(rsp_take);
      if (rsp_take) begin
        rsp_lost <= (rsp_lost && !rsp_first) || !lane.rsp_ok;
        if (rsp_col == POS_LAST) begin
          rsp_col <= '0;
          rsp_row <= rsp_last ? '0 : rsp_row + 1'b1;
        end else begin
          rsp_col <= rsp_col + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_take && rsp_first) rsp_ctx <= req_ctx;
    if (rsp_take && rsp_last) end_ctx <= rsp_ctx;
  end

  bs_desc_acc u_acc (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (rsp_take),
      .in_data    (lane.rsp_data),
      .in_row     (rsp_row),
      .in_col     (rsp_col),
      .in_cos     (rsp_ctx.cos_a),
      .in_sin     (rsp_ctx.sin_a),
      .read_region(vec_region),
      .read_sums  (vec_read),
      .last_add   (acc_last_add),
      .busy       (acc_busy)
  );

  // Completion pulses. A lost point is accepted only once no read is outstanding, so
  // its pulses never meet those of the point before it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      haar_done <= 1'b0;
      abort_valid <= 1'b0;
      resolve.valid <= 1'b0;
      done_pending <= 1'b0;
    end else begin
      haar_done <= accept_lost || (rsp_take && rsp_last);
      abort_valid <= accept_lost || (rsp_take && rsp_last && (rsp_lost && !rsp_first || !lane.rsp_ok));
      resolve.valid <= accept_lost || (rsp_take && rsp_last && (rsp_lost && !rsp_first || !lane.rsp_ok));
      if (rsp_take && rsp_last) done_pending <= !(rsp_lost || !lane.rsp_ok);
      else if (acc_last_add) done_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_lost) begin
      haar_stream <= ori_i.point.stream;
      haar_scale <= ori_i.point.scale;
      abort_slot <= ori_i.slot;
      resolve.stream <= ori_i.point.stream;
      resolve.frame <= ori_i.point.frame;
      resolve.epoch <= ori_i.point.epoch;
    end else begin
      haar_stream <= rsp_ctx.point.stream;
      haar_scale <= rsp_ctx.point.scale;
      abort_slot <= rsp_ctx.slot;
      resolve.stream <= rsp_ctx.point.stream;
      resolve.frame <= rsp_ctx.point.frame;
      resolve.epoch <= rsp_ctx.point.epoch;
    end
    resolve.reason <= RSN_ROW_LOST;
  end

  // Sums to bs_norm, one subregion per beat, starting the cycle after the last addition
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vec_run <= 1'b0;
      vec_region <= '0;
      vec.valid <= 1'b0;
    end else begin
      if (acc_last_add && done_pending) begin
        vec_run <= 1'b1;
        vec_region <= '0;
      end else if (vec_run) begin
        vec_region <= vec_region + 1'b1;
        if (vec_region == 4'd15) vec_run <= 1'b0;
      end
      vec.valid <= vec_run;
    end
  end

  always_ff @(posedge clk) begin
    vec.beat <= vec_region;
    vec.sums <= vec_read;
  end

  assign vec.point = end_ctx.point;
  assign vec.slot = end_ctx.slot;
  assign vec.upright = end_ctx.upright;
  assign vec.angle = end_ctx.angle;

  assign busy = !addr_idle || (outstanding != '0) || acc_busy || vec_run || vec.valid ||
      done_pending || haar_done;
endmodule
