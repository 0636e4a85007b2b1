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

  // Cycles from the end of a cut frame to its replay, and the width that a next frame
  // needs beyond the replayed row's columns so that the replay, the closure and the end
  // rows finish before its first sampled line
  localparam int MSR_REPLAY_DELAY = 3;
  localparam int MSR_REPLAY_SLACK = 24;

  // Column count by constant reciprocal: ceil(w / s0) = ((w + s0 - 1) * recip) >> 20
  localparam int MSR_RECIP_SHIFT = 20;

  localparam int MSR_AGE_W = LINE_PERIOD_W + 3;

  function automatic int msr_recip(input int s0);
    return ((1 << MSR_RECIP_SHIFT) + s0 - 1) / s0;
  endfunction

  function automatic int msr_cols(input int max_width, input int s0);
    return (max_width + s0 - 1) / s0;
  endfunction

endpackage
