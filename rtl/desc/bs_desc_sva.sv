// Checker of bs_desc: the point handshake, the read count, order and timing of every point, one
// completion per point, aborts and the beat order towards bs_norm.
module bs_desc_sva
  import bs_pkg::*;
  import bs_desc_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ori_valid,
    input logic                          ori_ready,
    input logic                          ori_lost,
    input logic                          ori_upright,
    input bs_point_t                     ori_point,
    input logic        [     SLOT_W-1:0] ori_slot,
    input logic signed [     TRIG_W-1:0] ori_cos,
    input logic signed [     TRIG_W-1:0] ori_sin,
    input logic                          req_valid,
    input logic signed [SMP_COORD_W-1:0] req_v,
    input logic                          req_last,
    input logic                          rsp_valid,
    input logic        [            9:0] outstanding,
    input logic                          haar_done,
    input logic                          abort_valid,
    input logic                          resolve_valid,
    input logic                          vec_valid,
    input logic        [            3:0] vec_beat
);
  localparam int READS = DESC_GRID * DESC_GRID;

  logic        [            9:0] reads;
  logic        [            1:0] pending;
  logic                          accept;
  logic                          accept_read;
  logic signed [SMP_COORD_W-1:0] centre_v;
  logic        [            9:0] since_accept;

  assign accept = ori_valid && ori_ready;
  assign accept_read = accept && !ori_lost;

  // Reads of the current point, and points between acceptance and haar_done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads   <= '0;
      pending <= '0;
    end else begin
      if (accept_read) reads <= '0;
      else if (req_valid) reads <= reads + 1'b1;
      pending <= pending + 2'(accept) - 2'(haar_done);
    end
  end

  // Cycles since the last point that reads was accepted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_accept <= '1;
    end else if (accept_read) begin
      since_accept <= 10'd1;
    end else if (since_accept != '1) begin
      since_accept <= since_accept + 1'b1;
    end
  end

  // Positions wrap modulo 2**SMP_COORD_W, so the offset of a read is taken in that width
  logic signed [SMP_COORD_W-1:0] read_offset;

  assign read_offset = req_v - centre_v;

  // Position of the point, from which every read stays within SMP_RADIUS_Q
  always_ff @(posedge clk) begin
    if (accept_read) centre_v <= bs_to_grid(ori_point.y, ori_point.scale);
  end

  // Point handshake
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ori_ready);
  a_ori_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ori_valid && !ori_ready |=> ori_valid && $stable(
      ori_point
  ) && $stable(
      ori_slot
  ) && $stable(
      ori_lost
  ) && $stable(
      ori_upright
  ));
  a_trig_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_read && !ori_upright |->
      (ori_cos < 0 ? -int'(ori_cos) : int'(ori_cos)) +
      (ori_sin < 0 ? -int'(ori_sin) : int'(ori_sin)) <= DESC_TRIG_SUM_MAX);

  // Reads
  a_read_count :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> reads < 10'(READS));
  a_read_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> (req_last == (reads == 10'(READS - 1))));
  a_first_read_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && reads == '0 |-> since_accept == 10'(DESC_SETUP_CYCLES));
  a_reads_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_last |=> req_valid);
  a_no_accept_while_reading :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !accept);
  a_read_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> (int'(read_offset) >= -SMP_RADIUS_Q) && (int'(read_offset) <= SMP_RADIUS_Q));
  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> outstanding != '0);

  // Completions
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) haar_done |-> pending != '0);
  a_two_points :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= 2'd2);
  a_abort_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) abort_valid |-> haar_done);
  a_resolve_with_abort :
  assert property (@(posedge clk) disable iff (!rst_n) resolve_valid == abort_valid);
  a_lost_reads_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) accept && ori_lost |=> !req_valid);

  // Beats to bs_norm
  a_vec_first :
  assert property (@(posedge clk) disable iff (!rst_n) vec_valid && !$past(
      vec_valid
  ) |-> vec_beat == 4'd0);
  a_vec_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_valid && vec_beat != 4'd15 |=> vec_valid && vec_beat == $past(
      vec_beat
  ) + 4'd1);
  a_vec_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_valid && vec_beat == 4'd15 |=> !vec_valid);
endmodule
