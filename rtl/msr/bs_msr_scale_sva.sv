// Checker of the write side of one scale: the end-of-frame rows never meet the rows of a
// line, the replay of a cut frame never meets a line, the Haar producer's clamp column
// never meets a sample, the queue in front of the Haar side never overflows, and only a
// refused frame, which stores nothing, can displace a waiting frame end.
module bs_msr_scale_sva
  import bs_msr_pkg::*;
#(
    parameter int PENDING_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic sii_seq_active,
    input logic haar_seq_active,
    input logic line_adv,
    input logic sii_done,
    input logic haar_adv,
    input logic haar_flush_adv,
    input logic haar_done,
    input logic haar_smp,
    input logic haar_busy,
    input logic smp_valid,
    input logic replay_run,
    input logic replay_adv,
    input logic clamp_step,
    input logic end_in,
    input logic end_event,
    input logic end_taken,
    input logic hold_overflow,
    input logic hold_merge_late,
    input logic in_sof,
    input logic in_eof,
    input logic open,
    input logic [PENDING_W-1:0] ends_pending,
    input logic [MSR_HOLD_ENDS-1:0] hold_ends,
    input logic end_next,
    input logic refused,
    input logic line_first,
    input logic line_end,
    input logic sample,
    input logic displaced,
    input logic end_refused
);

  a_sii_end_rows_alone :
  assert property (@(posedge clk) disable iff (!rst_n) sii_seq_active |-> !line_adv && !sii_done)
  else $error("SII end-of-frame rows met the rows of a line");

  a_haar_end_rows_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      haar_seq_active |-> !haar_adv && !haar_flush_adv && !haar_done)
  else $error("Haar end-of-frame rows met the rows of a line");

  a_replay_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_run |-> !haar_smp && !haar_adv && !haar_flush_adv && !haar_seq_active)
  else $error("replay met the samples or rows of a line");

  a_replay_adv_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_adv |-> !haar_adv && !haar_flush_adv && !haar_seq_active)
  else $error("replay started a row together with another row");

  a_busy_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      haar_busy |-> !haar_smp && !haar_adv && !haar_flush_adv && !end_taken)
  else $error("Haar side took an event while busy");

  a_clamp_alone :
  assert property (@(posedge clk) disable iff (!rst_n) clamp_step |-> !smp_valid)
  else $error("clamp column met a sample");

  // A frame end arrives two cycles after its token, when the next frame has sent no
  // sample or row start yet.
  a_end_after_events :
  assert property (@(posedge clk) disable iff (!rst_n) end_in |-> !end_event)
  else $error("frame end shares a cycle with a sample or row start");

  a_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n) !hold_overflow)
  else $error("Haar event queue overflow");

  a_end_merge_adjacent :
  assert property (@(posedge clk) disable iff (!rst_n) !hold_merge_late)
  else $error("frame end merged across events");

  a_sof_closed :
  assert property (@(posedge clk) disable iff (!rst_n) in_sof |-> !open)
  else $error("start of frame while a frame is open");

  a_tokens_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(in_sof && in_eof))
  else $error("start and end of frame in one cycle");

  // Refused frames
  a_refuse_at_four :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_sof |-> refused == (ends_pending >= PENDING_W'(MSR_HOLD_ENDS)))
  else $error("frame refusal does not follow the count of waiting frame ends");

  a_refused_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      refused |-> !line_first && !line_end && !sample)
  else $error("refused frame stored a row or sent a Haar event");

  a_displacing_refused :
  assert property (@(posedge clk) disable iff (!rst_n) displaced |-> end_refused)
  else $error("frame end of a frame that was not refused displaced a waiting end");

  // The refusal reads its own count, so the count is checked against the queue's places
  // and the two ends on their way there.
  a_ends_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      ends_pending == PENDING_W'($countones(hold_ends)) + PENDING_W'(end_next)
          + PENDING_W'(end_in))
  else $error("count of waiting frame ends differs from the queue");

  a_ends_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ends_pending <= PENDING_W'(MSR_HOLD_ENDS + 2))
  else $error("count of waiting frame ends out of range");

endmodule
