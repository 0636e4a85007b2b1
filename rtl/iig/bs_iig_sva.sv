// Checks on the ingress unit: always ready, frame tokens apart from each other and within
// the detector's queue, rows of the line buffer completed only after their lines started.
module bs_iig_sva
  import bs_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                s_axis_tready,
    input logic                s_axis_tvalid,
    input logic                s_axis_tuser,
    input logic                epoch_switch,
    input logic                in_frame,
    input logic                sof_d,
    input logic                epoch_only_d,
    input logic                eof_d,
    input logic                eof_late,
    input logic                line_start,
    input logic                timing_err_d,
    input logic [         2:0] tok_held,
    input logic                tok_pop,
    input logic [ROWSEQ_W-1:0] done_seq,
    input logic [ROWSEQ_W-1:0] line_seq
);

  // The camera is never held
  assert property (@(posedge clk) rst_n |-> s_axis_tready);

  // Epoch switches only at a start of frame
  assert property (@(posedge clk) epoch_switch |-> s_axis_tvalid && s_axis_tuser);

  // One token a cycle, and a start only from a closed frame. An end on the start beat is
  // sent in the next cycle, which must be free.
  assert property (@(posedge clk) disable iff (!rst_n)
                   eof_late |-> !(sof_d || epoch_only_d || eof_d));
  assert property (@(posedge clk) disable iff (!rst_n) !(epoch_only_d && (sof_d || eof_d)));
  assert property (@(posedge clk) disable iff (!rst_n) sof_d |-> !in_frame);

  // Tokens held by the detector fit its queue, and it pops only what it holds
  assert property (@(posedge clk) disable iff (!rst_n) tok_held <= 3'd4);
  assert property (@(posedge clk) disable iff (!rst_n) tok_pop |-> tok_held != '0);

  // Timing errors are judged at line starts only
  assert property (@(posedge clk) disable iff (!rst_n) timing_err_d |-> line_start);

  // A row completes only after its line started
  logic [ROWSEQ_W-1:0] seq_gap;
  assign seq_gap = line_seq + 1'b1 - done_seq;
  assert property (@(posedge clk) disable iff (!rst_n) !seq_gap[ROWSEQ_W-1]);

endmodule

bind bs_iig bs_iig_sva u_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tready(s_axis_tready),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tuser (s_axis_tuser),
    .epoch_switch (epoch_switch),
    .in_frame     (in_frame),
    .sof_d        (sof_d),
    .epoch_only_d (epoch_only_d),
    .eof_d        (eof_d),
    .eof_late     (eof_late),
    .line_start   (line_start),
    .timing_err_d (timing_err_d),
    .tok_held     (tok_held),
    .tok_pop      (lb.tok_pop),
    .done_seq     (lb.done_seq),
    .line_seq     (lb.line_seq)
);
