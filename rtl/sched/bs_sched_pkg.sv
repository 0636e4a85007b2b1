// Dispatch timing constants and the weight reciprocal table.
package bs_sched_pkg;
  import bs_pkg::*;

  // Head flag pipeline depth, and the slack added for it and the decision stages
  localparam int SCHED_EVAL_LAT = 8;
  localparam int SCHED_MARGIN = 16;

  // Worst-case dispatch to last read, oriented and upright
  localparam int T_ORI = ENG_ORI_CYCLES_MAX + 2 * ENG_DESC_CYCLES_MAX + SCHED_MARGIN;
  localparam int T_UPRIGHT = 2 * ENG_DESC_CYCLES_MAX + SCHED_MARGIN;

  // Points of its own weight a stream may bank while it is idle or held back
  localparam int CREDIT_POINTS = 8;
  localparam int VT_W = 24;
  localparam int INC_W = 17;

  // Later frame ends that can fall within one ring of Haar rows: the shortest frame of the
  // front end's 32 lines has ceil(32 / 5) + 2 = 9 sequence numbers at the largest scale
  localparam int MIN_FRAME_LINES = 32;
  localparam int MIN_FRAME_SEQ = (MIN_FRAME_LINES + 4) / 5 + 2;
  localparam int LATER_ENDS = (HAAR_ROWS + FAST_ROWS + MIN_FRAME_SEQ - 1) / MIN_FRAME_SEQ;
  localparam int ENDS_W = $clog2(LATER_ENDS + 2);

  // Time widths: rows left are limited to 8 bits, the row period is s0 times a line period
  localparam int ROWS_W = 8;
  localparam int PERIOD_W = LINE_PERIOD_W + 3;
  localparam int TIME_W = ROWS_W + PERIOD_W + 1;

  // Ledger counts per stream and frame tag or epoch
  localparam int LEDGER_W = 10;
  // Ends of frame waiting on one frame tag. A write stall of any length stacks up the ends
  // of every fourth frame behind a held record, so this is sized like a frame number
  // (16 bits over four tags) rather than by the frame rate.
  localparam int LEDGER_PEND_W = 14;
  localparam int PTS_IN_FLIGHT_W = 6;

  typedef logic [INC_W-1:0] inc_table_t[256];

  // floor(65536 / w), weight 0 read as 1
  function automatic inc_table_t build_inc_table();
    inc_table_t table_out;
    for (int w = 0; w < 256; w++) begin
      table_out[w] = INC_W'(65536 / ((w == 0) ? 1 : w));
    end
    return table_out;
  endfunction

  localparam inc_table_t INC_TABLE = build_inc_table();

endpackage
