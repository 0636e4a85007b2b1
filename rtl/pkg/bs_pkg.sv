// Shared widths, fields, record layout and helper functions of Balasore-SURF.
package bs_pkg;

  // Fixed limits
  localparam int MAX_STREAMS = 4;
  localparam int STREAM_W = 2;
  localparam int NUM_SCALES = 4;
  localparam int SCALE_W = 2;
  localparam int MAX_ENGINES = 4;
  localparam int ENGINE_W = 2;

  // Pixels and frame geometry
  localparam int PIX_W = 8;
  localparam int POS_W = 12;
  localparam int LINE_PERIOD_W = 16;

  // Keypoint coordinates, 12.4 unsigned
  localparam int COORD_FRAC_W = 4;
  localparam int COORD_W = 16;

  // Scaled-grid coordinates of the window rows, signed with FRAC_W fraction bits per axis
  localparam int FRAC_W = 8;
  localparam int SCOORD_W = 20;

  // Engine sample positions, signed with SMP_FRAC_W fraction bits per axis
  localparam int SMP_FRAC_W = 12;
  localparam int SMP_COORD_W = 24;

  // Integral widths
  // LB_W holds the largest Hessian box sum (255 * 33 * 51 < 2**19).
  // SII_W holds the whole integral (255 * 1280 * 800 < 2**28).
  localparam int LB_W = 19;
  localparam int SII_W = 28;
  localparam int HAAR_W = 16;

  // Interpolated lane data
  // SII lane: sum of weight * integral modulo 2**SII_IW, weights in units of 2**-(2*SMP_FRAC_W).
  localparam int SII_IW = 44;
  localparam int HAARI_W = 24;

  // Store geometry
  localparam int SII_ROWS = 42;
  localparam int HAAR_ROWS = 50;
  localparam int ROWSEQ_W = 16;
  // Descriptor sample radius 11.5 * sqrt(2) cells, rounded up, in units of 2**-FRAC_W
  localparam int DESC_RADIUS_Q = 4164;
  // The same radius in units of 2**-SMP_FRAC_W
  localparam int SMP_RADIUS_Q = DESC_RADIUS_Q << (SMP_FRAC_W - FRAC_W);
  localparam int STORE_RD_LAT = 4;
  // Rows that may complete in a ring without a full row period, at one frame boundary
  localparam int FAST_ROWS = 3;

  // Engine timing bounds the dispatch deadline relies on, in cycles: dispatch to the
  // orientation result, and descriptor start to the return of its last Haar read.
  localparam int ENG_ORI_CYCLES_MAX = 320;
  localparam int ENG_DESC_CYCLES_MAX = 620;

  // Frames and configuration epochs
  localparam int FTAG_W = 2;
  localparam int EPOCH_W = 2;
  localparam int FRAME_NUM_W = 16;

  // Detection results
  localparam int RESP_W = 32;
  localparam int SIGMA_W = 16;

  // Orientation and descriptor
  localparam int ANGLE_W = 16;
  localparam int TRIG_W = 16;
  localparam int DESC_DIM = 64;
  localparam int DESC_SUM_W = 32;
  localparam int DESC_OUT_W = 16;

  // Records and output
  localparam int ADDR_W = 40;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int REC_BYTES = 144;
  localparam int REC_BEATS = 9;
  localparam int BEAT_W = 4;
  localparam int CREDITS_PER_ENGINE = 4;
  localparam int SLOT_W = 2;
  localparam int RING_IDX_W = 16;

  // Configuration fields
  localparam int WEIGHT_W = 8;
  localparam int PTS_W = 16;
  localparam int GRID_W = 5;
  localparam int GAIN_W = 5;

  // Previous-frame matching
  // Components are reduced to int8 by a rounded arithmetic shift of MATCH_DESC_SHIFT, so
  // unit length (32767) becomes 256 and components up to 0.496 stay below saturation.
  localparam int MATCH_DESC_SHIFT = 7;
  localparam int MATCH_DESC_W = 8;
  localparam int MATCH_DIST_W = 22;
  localparam int MATCH_SHIFT_W = 3;
  localparam int MATCH_RADIUS_W = 8;
  localparam int MATCH_VISIT_W = 8;
  localparam int MATCH_RATIO_W = 8;
  localparam int MATCH_SHIFT_MIN = 5;
  localparam int MATCH_SHIFT_MAX = 7;
  localparam int MATCH_VISIT_MAX = 128;
  localparam int MATCH_REGIONS = 3;
  localparam int MATCH_ENTRY_BYTES = 16;

  // APB
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // Frame token: start of frame carries the epoch the frame runs under, end of frame
  // carries the number of lines actually ingested. A disabled frame that starts a new
  // epoch sends a start token with epoch_only set, which moves the epoch and opens no frame.
  typedef struct packed {
    logic                   eof;
    logic                   epoch_only;
    logic                   truncated;
    logic [EPOCH_W-1:0]     epoch;
    logic [FTAG_W-1:0]      frame;
    logic [FRAME_NUM_W-1:0] frame_num;
    logic [POS_W-1:0]       rows;
  } bs_tok_t;

  // Active per-stream configuration, one bank per epoch parity
  typedef struct packed {
    logic                     enable;
    logic                     upright;
    logic [POS_W-1:0]         width;
    logic [POS_W-1:0]         height;
    logic [LINE_PERIOD_W-1:0] line_period;
    logic [WEIGHT_W-1:0]      weight;
    logic [PTS_W-1:0]         min_pts;
    logic [PTS_W-1:0]         max_pts;
    logic [GRID_W-1:0]        grid_x;
    logic [GRID_W-1:0]        grid_y;
    logic [RESP_W-1:0]        th_init;
    logic [RESP_W-1:0]        th_min;
    logic [RESP_W-1:0]        th_max;
    logic [GAIN_W-1:0]        th_gain;
    logic [ADDR_W-1:0]        ring_base;
    logic [RING_IDX_W-1:0]    ring_records;
    logic [RING_IDX_W-1:0]    ring_thresh;
    logic [ADDR_W-1:0]        win_base;
    logic [ADDR_W-1:0]        win_limit;
    logic                     match_enable;
    logic                     match_sign;
    logic [MATCH_SHIFT_W-1:0] match_shift;
    logic [MATCH_RADIUS_W-1:0] match_radius;
    logic [MATCH_VISIT_W-1:0] match_visit_max;
    logic [MATCH_RATIO_W-1:0] match_ratio;
    logic [ADDR_W-1:0]        match_base;
    logic [RING_IDX_W-1:0]    match_size;
  } bs_cfg_t;

  // Candidate from non-maximum suppression
  typedef struct packed {
    logic [SCALE_W-1:0]     scale;
    logic [FTAG_W-1:0]      frame;
    logic [COORD_W-1:0]     x;
    logic [COORD_W-1:0]     y;
    logic [SIGMA_W-1:0]     sigma;
    logic [RESP_W-1:0]      response;
    logic                   lap_sign;
  } bs_cand_t;

  // Admitted point, as queued and dispatched
  typedef struct packed {
    logic [STREAM_W-1:0]    stream;
    logic [SCALE_W-1:0]     scale;
    logic [EPOCH_W-1:0]     epoch;
    logic [FTAG_W-1:0]      frame;
    logic [FRAME_NUM_W-1:0] frame_num;
    logic [COORD_W-1:0]     x;
    logic [COORD_W-1:0]     y;
    logic [SIGMA_W-1:0]     sigma;
    logic [RESP_W-1:0]      response;
    logic                   lap_sign;
    logic [ROWSEQ_W-1:0]    ori_top;
    logic [ROWSEQ_W-1:0]    ori_bot;
    logic [ROWSEQ_W-1:0]    desc_top;
    logic [ROWSEQ_W-1:0]    desc_bot;
  } bs_point_t;

  // Rejection and drop reasons
  typedef enum logic [3:0] {
    RSN_EMITTED    = 4'd0,
    RSN_CELL_CAP   = 4'd1,
    RSN_FRAME_CAP  = 4'd2,
    RSN_QUEUE_FULL = 4'd3,
    RSN_DEADLINE   = 4'd4,
    RSN_RING_FULL  = 4'd5,
    RSN_ROW_LOST   = 4'd6,
    RSN_STALE      = 4'd7,
    RSN_WINDOW     = 4'd8,
    RSN_BUS_ERROR  = 4'd9
  } bs_reason_e;

  // End of an admitted point's life: emitted or dropped with a reason
  typedef struct packed {
    logic                valid;
    logic [STREAM_W-1:0] stream;
    logic [FTAG_W-1:0]   frame;
    logic [EPOCH_W-1:0]  epoch;
    bs_reason_e          reason;
  } bs_resolve_t;

  // Per-stream front-end error and admission events, one-cycle pulses
  typedef struct packed {
    logic ingress_err;
    logic timing_err;
  } bs_iig_evt_t;

  typedef struct packed {
    logic candidate;
    logic admitted;
    logic rej_cell;
    logic rej_frame;
    logic rej_queue;
  } bs_adm_evt_t;

  // Record header, bytes 0 to 15, little endian
  typedef struct packed {
    logic [SIGMA_W-1:0]     sigma;
    logic [FRAME_NUM_W-1:0] frame_num;
    logic [RESP_W-1:0]      response;
    logic [ANGLE_W-1:0]     angle;
    logic [7:0]             flags;
    logic [7:0]             scale_code;
    logic [COORD_W-1:0]     y;
    logic [COORD_W-1:0]     x;
  } bs_rec_hdr_t;

  localparam int FLAG_LAP = 0;
  localparam int FLAG_UPRIGHT = 1;

  // Match entry, 16 bytes little endian, one 128-bit beat
  typedef struct packed {
    logic [31:0]             second_dist;
    logic [31:0]             best_dist;
    logic [7:0]              candidates;
    logic [7:0]              flags;
    logic [RING_IDX_W-1:0]   best_idx;
    logic [FRAME_NUM_W-1:0]  frame_num;
    logic [RING_IDX_W-1:0]   ring_idx;
  } bs_match_entry_t;

  localparam int MFLAG_FOUND = 0;
  localparam int MFLAG_RATIO = 1;
  localparam int MFLAG_NO_PREV = 2;
  localparam int MFLAG_PREV_CUT = 3;
  localparam int MFLAG_CAPPED = 4;

  // Scale index to store cell size s0
  function automatic logic [2:0] bs_cell_size(input logic [SCALE_W-1:0] scale);
    return 3'(scale) + 3'd2;
  endfunction

  // Pixel coordinate (12.4) to scaled-grid coordinate.
  // Grid point u holds the integral up to pixel s0*u + s0 - 1, so u = (x + 0.5) / s0 - 1.
  // The quotient is floored, and is exact because 2**24 / s0 is rounded up and the
  // dividend stays below 2**20.
  function automatic logic signed [SCOORD_W-1:0] bs_to_scaled(input logic [COORD_W-1:0] coord,
                                                              input logic [SCALE_W-1:0] scale);
    logic [19:0] dividend;
    logic [24:0] recip;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the quotient bits of the reciprocal product are kept
    logic [44:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [SCOORD_W-2:0] quotient;
    dividend = {coord + 16'd8, 4'd0};
    case (scale)
      2'd0: recip = 25'd8388608;
      2'd1: recip = 25'd5592406;
      2'd2: recip = 25'd4194304;
      default: recip = 25'd3355444;
    endcase
    product = 45'(dividend) * 45'(recip);
    quotient = product[24+SCOORD_W-2:24];
    return $signed({1'b0, quotient}) - SCOORD_W'(1 << FRAC_W);
  endfunction

  // Pixel coordinate (12.4) to engine sample position, the same quotient as bs_to_scaled
  // with SMP_FRAC_W fraction bits. It is exact because 2**26 / s0 is rounded up and the
  // dividend stays below 2**25.
  localparam int GRID_DIV_W = COORD_W + 1 + SMP_FRAC_W - COORD_FRAC_W;

  function automatic logic signed [SMP_COORD_W-1:0] bs_to_grid(input logic [COORD_W-1:0] coord,
                                                               input logic [SCALE_W-1:0] scale);
    logic [GRID_DIV_W-1:0] dividend;
    logic [26:0] recip;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the quotient bits of the reciprocal product are kept
    logic [GRID_DIV_W+26:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [SMP_COORD_W-1:0] quotient;
    dividend = {17'(coord) + 17'd8, (SMP_FRAC_W - COORD_FRAC_W)'(0)};
    case (scale)
      2'd0: recip = 27'd33554432;
      2'd1: recip = 27'd22369622;
      2'd2: recip = 27'd16777216;
      default: recip = 27'd13421773;
    endcase
    product = (GRID_DIV_W + 27)'(dividend) * (GRID_DIV_W + 27)'(recip);
    quotient = product[26+SMP_COORD_W-1:26];
    return $signed(quotient - SMP_COORD_W'(1 << SMP_FRAC_W));
  endfunction

endpackage
