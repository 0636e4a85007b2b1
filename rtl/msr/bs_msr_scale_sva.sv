// Checker of the write side of one scale: the end-of-frame rows never meet the rows of a
// line, the replay of a cut frame never meets a line, and the Haar producer's clamp
// column never meets a sample.
module bs_msr_scale_sva (
    input logic clk,
    input logic rst_n,
    input logic seq_active,
    input logic line_adv,
    input logic flush_adv,
    input logic sii_done,
    input logic haar_done,
    input logic smp_valid,
    input logic line_smp,
    input logic replay_run,
    input logic replay_adv,
    input logic clamp_step,
    input logic in_sof,
    input logic in_eof,
    input logic open
);

  a_end_rows_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_active |-> !line_adv && !flush_adv && !sii_done && !haar_done)
  else $error("end-of-frame rows met the rows of a line");

  a_replay_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_run |-> !line_smp && !line_adv && !flush_adv && !seq_active)
  else $error("replay met the samples or rows of a line");

  a_replay_adv_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_adv |-> !line_adv && !flush_adv && !seq_active)
  else $error("replay started a row together with another row");

  a_clamp_alone :
  assert property (@(posedge clk) disable iff (!rst_n) clamp_step |-> !smp_valid)
  else $error("clamp column met a sample");

  a_sof_closed :
  assert property (@(posedge clk) disable iff (!rst_n) in_sof |-> !open)
  else $error("start of frame while a frame is open");

  a_tokens_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(in_sof && in_eof))
  else $error("start and end of frame in one cycle");

endmodule
