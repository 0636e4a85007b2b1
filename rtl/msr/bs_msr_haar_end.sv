// End of frame at the Haar side of one scale. A whole frame closes a fixed time after the
// Haar side takes its end. A cut frame first replays its last complete row through the
// Haar producer, one column per cycle, and closes after it. After the closure the rows
// up to the lower margin row pass through the Haar ring one per cycle.
module bs_msr_haar_end
  import bs_pkg::*;
  import bs_msr_pkg::*;
#(
    parameter int COL_W = 9,
    parameter int RING_SLOT_W = 6
) (
    input logic clk,
    input logic rst_n,

    // Frame end taken from the queue
    input logic                 end_valid,
    input logic                 end_cut,
    input logic                 end_whole,
    input logic                 end_started,
    input logic [          1:0] end_lane,
    input logic [MSR_IDX_W-1:0] end_rows,
    input logic [ ROWSEQ_W-1:0] end_seq,
    input logic [   FTAG_W-1:0] end_frame,
    input logic [    COL_W-1:0] end_cols,
    input logic                 hold_full,

    // Haar ring
    input  logic [RING_SLOT_W-1:0] line_slot,
    input  logic [RING_SLOT_W-1:0] next_slot,
    input  logic [   ROWSEQ_W-1:0] top_seq,
    input  logic [   ROWSEQ_W-1:0] newest_seq,
    output logic                   busy,
    output logic                   seq_active,
    output logic                   seq_go,
    output logic                   seq_adv,

    // Closure
    output logic                 closing,
    output logic [   FTAG_W-1:0] close_frame,
    output logic [ ROWSEQ_W-1:0] close_end_seq,
    output logic [MSR_IDX_W-1:0] close_rows,
    output logic                 close_whole,

    // Replay samples
    output logic                   replay_run,
    output logic                   replay_adv,
    output logic                   replay_last,
    output logic [      COL_W-1:0] replay_col,
    output logic [  MSR_IDX_W-1:0] replay_row,
    output logic [            1:0] replay_lane,
    output logic [     FTAG_W-1:0] replay_frame,
    output logic [RING_SLOT_W-1:0] replay_slot
);

  localparam int WAIT_W = $clog2(MSR_EOF_WAIT + 1);
  localparam int REPLAY_WAIT_W = $clog2(MSR_REPLAY_DELAY + 1);

  logic [  WAIT_W-1:0] eof_wait;
  logic [ROWSEQ_W-1:0] target;

  assign closing = eof_wait == WAIT_W'(1);

  // Replay of a cut frame's last complete row. It starts a few cycles after the frame's
  // last event, so that it follows the clamp column of a line that ended with the frame,
  // and the frame closes after it. A full queue, which the ingress contract rules out,
  // stops the replay and skips those of waiting frames, whose flushed rows then pass
  // without a tag like the other end rows.
  logic                     replay_cut;
  logic                     replay_stop;
  logic [REPLAY_WAIT_W-1:0] replay_wait;
  logic                     replay_start;
  logic                     replay_adv_need;
  logic [        COL_W-1:0] replay_col_last;

  assign replay_cut = end_valid && end_cut && !hold_full;
  assign replay_stop = hold_full && (replay_wait != '0 || replay_run);
  assign replay_start = replay_wait == REPLAY_WAIT_W'(1);
  assign replay_last = replay_run && replay_col == replay_col_last;
  assign replay_adv = replay_start && replay_adv_need;
  assign busy = replay_wait != '0 || replay_run || eof_wait != '0 || seq_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_wait <= '0;
      replay_run  <= 1'b0;
    end else begin
      if (replay_cut) begin
        replay_wait <= REPLAY_WAIT_W'(MSR_REPLAY_DELAY - MSR_END_LAG);
      end else if (replay_stop) begin
        replay_wait <= '0;
      end else if (replay_wait != '0) begin
        replay_wait <= replay_wait - 1'b1;
      end
      if (replay_last || replay_stop) begin
        replay_run <= 1'b0;
      end else if (replay_start) begin
        replay_run <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (replay_cut) begin
      replay_row <= end_rows - 1'b1;
      replay_lane <= end_lane;
      replay_frame <= end_frame;
      replay_adv_need <= !end_started;
      replay_slot <= end_started ? line_slot : next_slot;
      replay_col_last <= end_cols - 1'b1;
    end
    if (replay_start) begin
      replay_col <= '0;
    end else if (replay_run) begin
      replay_col <= replay_col + 1'b1;
    end
  end

  // Closure and end rows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eof_wait   <= '0;
      seq_active <= 1'b0;
    end else begin
      if (end_valid && !replay_cut) begin
        eof_wait <= WAIT_W'(MSR_EOF_WAIT - MSR_END_LAG);
      end else if (replay_last || replay_stop) begin
        eof_wait <= WAIT_W'(MSR_EOF_WAIT);
      end else if (eof_wait != '0) begin
        eof_wait <= eof_wait - 1'b1;
      end
      if (closing) begin
        seq_active <= 1'b1;
      end else if (!seq_go) begin
        seq_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (end_valid) begin
      close_frame <= end_frame;
      close_end_seq <= end_seq;
      close_rows <= end_rows;
      close_whole <= end_whole;
    end
    if (closing) begin
      target <= close_end_seq;
    end
  end

  // Rows that are never written pass through the Haar ring one per cycle.
  assign seq_go  = seq_active && (newest_seq != target);
  assign seq_adv = seq_go && (top_seq == newest_seq);

endmodule
