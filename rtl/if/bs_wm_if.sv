// Row watermarks of one stream's stores, per scale, from bs_msr to bs_adm and bs_sched.
// Row sequence numbers run on across frames per (stream, scale): scaled row v of frame f
// has sequence number fbase[f] + v, and fbase of the next frame is fbase[f] + rows + 2,
// which leaves one number for the clamp (SII) or lower margin (Haar) row and one for the
// next frame's upper margin row at fbase - 1.
interface bs_wm_if;
  import bs_pkg::*;

  // Newest complete row and oldest live row of each ring
  logic [NUM_SCALES-1:0]                    sii_any;
  logic [NUM_SCALES-1:0][ROWSEQ_W-1:0]      sii_newest;
  logic [NUM_SCALES-1:0][ROWSEQ_W-1:0]      sii_oldest;
  logic [NUM_SCALES-1:0]                    haar_any;
  logic [NUM_SCALES-1:0][ROWSEQ_W-1:0]      haar_newest;
  logic [NUM_SCALES-1:0][ROWSEQ_W-1:0]      haar_oldest;

  // Cycles since the newest Haar row completed, saturating
  logic [NUM_SCALES-1:0][LINE_PERIOD_W+2:0] haar_age;

  // Per frame tag: base sequence number, and end of frame published in both rings
  logic [NUM_SCALES-1:0][(1<<FTAG_W)-1:0]               fbase_valid;
  logic [NUM_SCALES-1:0][(1<<FTAG_W)-1:0][ROWSEQ_W-1:0] fbase;
  logic [NUM_SCALES-1:0][(1<<FTAG_W)-1:0]               closed;
  logic [NUM_SCALES-1:0][(1<<FTAG_W)-1:0][ROWSEQ_W-1:0] last_seq;

  modport src(
      output sii_any, sii_newest, sii_oldest, haar_any, haar_newest, haar_oldest, haar_age,
      output fbase_valid, fbase, closed, last_seq
  );
  modport mon(
      input sii_any, sii_newest, sii_oldest, haar_any, haar_newest, haar_oldest, haar_age,
      input fbase_valid, fbase, closed, last_seq
  );
endinterface
