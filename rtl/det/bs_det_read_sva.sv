// Checks on the detector read stage: a started row runs to its end, and beats and
// tokens take separate cycles.
module bs_det_read_sva (
    input logic clk,
    input logic rst_n,
    input logic launch,
    input logic busy,
    input logic beat_valid,
    input logic beat_tok
);

  // A row is never cut short by the next start
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> !busy);

  // Beats and tokens take separate cycles
  assert property (@(posedge clk) disable iff (!rst_n) !(beat_valid && beat_tok));

endmodule

bind bs_det_read bs_det_read_sva u_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .launch    (launch),
    .busy      (busy),
    .beat_valid(beat_s0.valid),
    .beat_tok  (beat_s0.tok_valid)
);
