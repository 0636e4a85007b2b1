// Checker of the orientation unit's handshakes and timing, bound into bs_ori
module bs_ori_sva
  import bs_pkg::*;
  import bs_ori_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start_valid,
    input logic                    start_ready,
    input logic                    start_upright,
    input logic                    req_valid,
    input logic                    rsp_valid,
    input logic                    out_valid,
    input logic                    out_ready,
    input bs_point_t               out_point,
    input logic      [ SLOT_W-1:0] out_slot,
    input logic                    out_upright,
    input logic                    out_lost,
    input logic      [ANGLE_W-1:0] out_angle,
    input logic      [ TRIG_W-1:0] out_cos,
    input logic      [ TRIG_W-1:0] out_sin,
    input logic                    sii_done,
    input logic                    busy
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic start_fire;
  logic [8:0] requests;
  logic [1:0] done_pulses;

  assign start_fire = start_valid && start_ready;

  // Cycles since reset, so that history from before it is not checked
  logic [8:0] settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
    end else if (settled != 9'(ORI_LAT)) begin
      settled <= settled + 1'b1;
    end
  end

  // Reads and SII completions of the current point
  always_ff @(posedge clk) begin
    if (!rst_n || start_fire) begin
      requests <= '0;
      done_pulses <= '0;
    end else begin
      if (req_valid) requests <= requests + 1'b1;
      if (sii_done && done_pulses != 2'd3) done_pulses <= done_pulses + 1'b1;
    end
  end

  // No transfer while in reset
  a_reset_not_ready :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !start_ready);

  // Ready only when empty
  a_ready_empty :
  assert property (start_ready |-> !out_valid && !req_valid && !busy);

  // Result held until taken
  logic [ANGLE_W+2*TRIG_W+SLOT_W+1:0] result;

  assign result = {out_slot, out_upright, out_lost, out_angle, out_cos, out_sin};

  a_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(result) && $stable(out_point));

  // Result exactly ORI_LAT cycles after an oriented start, one after an upright one
  logic [ORI_LAT-1:0] oriented_history;
  logic               upright_before;
  logic               valid_before;
  logic               result_rise;

  logic               result_due;

  assign result_rise = out_valid && !valid_before;
  assign result_due  = oriented_history[ORI_LAT-1] || upright_before;

  always_ff @(posedge clk) begin
    oriented_history <= {oriented_history[ORI_LAT-2:0], start_fire && !start_upright};
    upright_before   <= start_fire && start_upright;
    valid_before     <= out_valid;
  end

  a_result_time :
  assert property (result_rise && (settled == 9'(ORI_LAT)) |-> result_due)
  else $error("orientation result not at its fixed latency");

  // Reads and answers only for the point held
  a_req_busy :
  assert property (req_valid |-> busy);

  a_rsp_busy :
  assert property (rsp_valid |-> busy);

  // 225 reads and one sii_done per oriented point, none for an upright one
  a_reads :
  assert property (result_rise && !out_upright |-> requests == 9'(LATTICE_READS));

  a_upright_reads :
  assert property (result_rise && out_upright |-> requests == '0);

  a_sii_done :
  assert property (result_rise && !out_upright |-> done_pulses == 2'd1);

  a_upright_sii_done :
  assert property (result_rise && out_upright |-> done_pulses == '0 && !sii_done);

endmodule

bind bs_ori bs_ori_sva u_ori_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .start_valid  (start_valid),
    .start_ready  (start_ready),
    .start_upright(start_upright),
    .req_valid    (lane.req_valid),
    .rsp_valid    (lane.rsp_valid),
    .out_valid    (ori_o.valid),
    .out_ready    (ori_o.ready),
    .out_point    (ori_o.point),
    .out_slot     (ori_o.slot),
    .out_upright  (ori_o.upright),
    .out_lost     (ori_o.lost),
    .out_angle    (ori_o.angle),
    .out_cos      (ori_o.cos_a),
    .out_sin      (ori_o.sin_a),
    .sii_done     (sii_done),
    .busy         (busy)
);
