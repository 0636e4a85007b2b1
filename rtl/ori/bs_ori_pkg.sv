// Orientation widths and lattice geometry
package bs_ori_pkg;
  import bs_pkg::*;

  // Lattice of 15x15 reads, offsets -7 to 7
  localparam int LATTICE = 15;
  localparam int LATTICE_READS = LATTICE * LATTICE;
  localparam int LATTICE_IDX_W = 4;
  localparam int READ_CNT_W = 8;

  // Haar box half side and sample radius, in cells
  localparam int HAAR_HALF = 2;
  localparam int SAMPLE_RADIUS_SQ = 36;

  // Lattice values keep 41 bits, enough for a side-4 Haar response times 2**24. The
  // responses then drop eight fraction bits.
  localparam int LAT_W = 41;
  localparam int HAAR_DROP = 8;
  localparam int HRESP_W = LAT_W - HAAR_DROP;

  // Weighted responses, bin and sector sums, squared sector sums
  localparam int GAUSS_W = 16;
  localparam int WRESP_W = 21;
  localparam int SUM_W = 27;
  localparam int SQ_W = 52;

  // Bins
  localparam int NUM_BINS = 36;
  localparam int BIN_W = 6;
  localparam int SECTOR_BINS = 6;

  // CORDIC: angle in 2**-20 turn, 16 iterations, companion vector at 2**18
  localparam int ZANGLE_W = 20;
  localparam int CORDIC_ITER = 16;
  localparam int BIN_CORDIC_IN_W = HRESP_W - 8;
  localparam int BIN_CORDIC_W = BIN_CORDIC_IN_W + 2;
  localparam int FINAL_CORDIC_W = SUM_W + 2;
  localparam int COMPANION_W = 21;
  localparam int TRIG_SHIFT = 4;

  // Acceptance to result of an oriented point, in cycles
  localparam int ORI_LAT = 319;

  // Sample position: 2**26 / s0 rounded up, per scale index
  localparam logic [26:0] SCALE_RECIP[NUM_SCALES] = '{
      27'd33554432,
      27'd22369622,
      27'd16777216,
      27'd13421773
  };

endpackage
