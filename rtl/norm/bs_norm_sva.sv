// Checker of bs_norm: sums arrive only while the unit is idle, the Newton product stays
// in the range its short subtraction relies on, and record beats leave in order.
module bs_norm_sva
  import bs_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              idle,
    input logic              vec_valid,
    input logic [       3:0] vec_beat,
    input logic              newton_check,
    input logic [      43:0] newton_prod,
    input logic              rec_valid,
    input logic [BEAT_W-1:0] rec_beat
);
  localparam logic [44:0] NEWTON_CENTRE = 45'd1 << 42;
  localparam logic [44:0] NEWTON_SPAN = 45'd1 << 36;

  a_vec_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) vec_valid && vec_beat == 4'd0 |-> idle);
  a_newton_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      newton_check |-> ({1'b0, newton_prod} > NEWTON_CENTRE - NEWTON_SPAN) &&
      ({1'b0, newton_prod} <= NEWTON_CENTRE + NEWTON_SPAN));
  a_rec_first :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid && !$past(
      rec_valid
  ) |-> rec_beat == '0);
  a_rec_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && rec_beat != BEAT_W'(REC_BEATS - 1) |=>
      rec_valid && rec_beat == $past(
      rec_beat
  ) + 1'b1);
  a_rec_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && rec_beat == BEAT_W'(REC_BEATS - 1) |=> !rec_valid);
  a_rec_in_reset :
  assert property (@(posedge clk) !rst_n |=> !rec_valid);
endmodule
