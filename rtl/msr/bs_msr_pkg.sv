// Store constants shared by the write side, the rings and the read ports.
package bs_msr_pkg;
  import bs_pkg::*;

  // Frame-relative grid row or column, signed, as on the read ports
  localparam int MSR_IDX_W = SCOORD_W - FRAC_W;

  // Row sequence number of the first frame's row 0 after reset
  localparam int MSR_SEQ_FIRST = 2;

  // Cycles from the end-of-frame token at the scale logic to the frame's closure, long
  // enough for the last Haar writes to land first
  localparam int MSR_EOF_WAIT = 10;

  // Cycles from the end of a cut frame to its replay, and from the end-of-frame token at
  // the scale logic to the Haar side taking the end
  localparam int MSR_REPLAY_DELAY = 3;
  localparam int MSR_END_LAG = 2;

  // Cycles from the end of a cut frame to the Haar side being free again, beyond the
  // replayed row's columns, and the frame ends that can wait for it
  localparam int MSR_REPLAY_SLACK = 24;
  localparam int MSR_HOLD_ENDS = 4;
  localparam int MSR_HOLD_SPARE = 48;

  // Column count by constant reciprocal: ceil(w / s0) = ((w + s0 - 1) * recip) >> 20
  localparam int MSR_RECIP_SHIFT = 20;

  localparam int MSR_AGE_W = LINE_PERIOD_W + 3;

  function automatic int msr_recip(input int s0);
    return ((1 << MSR_RECIP_SHIFT) + s0 - 1) / s0;
  endfunction

  function automatic int msr_cols(input int max_width, input int s0);
    return (max_width + s0 - 1) / s0;
  endfunction

  // Haar events that can arrive while a replay of cols columns runs. Only sampled lines
  // carry events, at most one per s0 beats, and they come at most once every s0 lines of
  // at least 64 beats, so the replay meets about (cols + slack) / s0^2 of them. The spare
  // entries take the events that arrive after the queue is full, while the Haar side ends
  // at most three frames without replays.
  function automatic int msr_hold_depth(input int cols, input int s0);
    return 1 << $clog2((cols + MSR_REPLAY_SLACK) / (s0 * s0) + MSR_HOLD_SPARE);
  endfunction

endpackage
