// Table words, queue elements and the query descriptor of the matcher.
package bs_match_pkg;
  import bs_pkg::*;

  // Slot and region numbers at their largest (MATCH_PTS up to 4096)
  localparam int MSLOT_W = 12;
  localparam int MREGION_W = 2;
  localparam int MCOUNT_W = MSLOT_W + 1;

  localparam int DESC8_W = DESC_DIM * MATCH_DESC_W;

  // Pending queue: 16 places per stream, nine 64-bit words per keypoint
  localparam int PEND_DEPTH = 16;
  localparam int PEND_WORD_W = 64;
  localparam int PEND_WORDS = REC_BEATS;
  localparam int PEND_PLACE_W = $clog2(PEND_DEPTH);

  // Entry FIFO towards the writer
  localparam int ENTRY_FIFO_DEPTH = 4;

  // Bucket address fields at k = 5, with room for bx + 1 and by + 1 of any keypoint
  function automatic int bucket_x_w(input int max_width);
    return $clog2(max_width / 32 + 2);
  endfunction

  function automatic int bucket_y_w(input int max_height);
    return $clog2(max_height / 32 + 2);
  endfunction

  // Keypoint header as kept in the pending queue (word 0)
  typedef struct packed {
    logic [EPOCH_W-1:0]     epoch;
    logic [FRAME_NUM_W-1:0] frame_num;
    logic                   sign;
    logic [COORD_W-1:0]     y;
    logic [COORD_W-1:0]     x;
  } kp_hdr_t;

  // Entry RAM row
  typedef struct packed {
    logic [MSLOT_W-1:0]    link;
    logic [DESC8_W-1:0]    desc;
    logic [RING_IDX_W-1:0] ring_idx;
    logic                  sign;
    logic [COORD_W-1:0]    y;
    logic [COORD_W-1:0]    x;
  } entry_row_t;

  // Head RAM row: entries in the bucket and its two newest slots
  typedef struct packed {
    logic [MCOUNT_W-1:0] count;
    logic [MSLOT_W-1:0]  h0;
    logic [MSLOT_W-1:0]  h1;
  } head_row_t;

  // Query from the order to the compare engine
  typedef struct packed {
    logic [STREAM_W-1:0]    stream;
    logic [EPOCH_W-1:0]     epoch;
    logic [FRAME_NUM_W-1:0] frame_num;
    logic [MREGION_W-1:0]   q_region;
    logic [MSLOT_W-1:0]     q_slot;
    logic                   prev_valid;
    logic [MREGION_W-1:0]   p_region;
    logic                   prev_cut;
  } query_t;

  // Region of a stream's table: free and cleared, waiting for its clear, or holding a frame.
  // A held region is current while the stream's output settings are those it was taken
  // under.
  typedef enum logic [1:0] {
    REGION_FREE  = 2'd0,
    REGION_CLEAR = 2'd1,
    REGION_HELD  = 2'd2
  } region_state_e;

  typedef struct packed {
    region_state_e          state;
    logic [FRAME_NUM_W-1:0] frame_num;
    logic [EPOCH_W-1:0]     epoch;
    logic                   current;
    logic [MCOUNT_W-1:0]    count;
    logic                   cut;
  } region_t;

  // Head of a stream's pending queue, as the insert stage sees it
  typedef struct packed {
    logic                    valid;
    logic                    discarded;
    logic [PEND_PLACE_W-1:0] place;
    logic [FRAME_NUM_W-1:0]  frame_num;
    logic [EPOCH_W-1:0]      epoch;
    logic [RING_IDX_W-1:0]   ring_idx;
  } pend_head_t;

  // What the insert stage does with a pending head
  typedef enum logic [2:0] {
    INS_WAIT       = 3'd0,
    INS_STORE      = 3'd1,
    INS_TAKE       = 3'd2,
    INS_NOT_STORED = 3'd3,
    INS_SKIP       = 3'd4
  } ins_action_e;

  // Query order element: a query names its region and slot, a done marker its frame
  localparam int ORDER_DATA_W = FRAME_NUM_W;

  typedef struct packed {
    logic                    marker;
    logic [ORDER_DATA_W-1:0] data;
  } order_elem_t;

  // Frame dones from the ledger not yet taken, per stream and frame tag. A write stall can
  // hold the done of one frame while the dones of frames with the other tags keep arriving,
  // and a done taken early counts below zero until the ledger's arrives, so the signed
  // count covers every frame number both ways.
  localparam int DONE_PENDING_W = FRAME_NUM_W - FTAG_W + 1;

  // Order places kept back for done markers, so that a marker always finds a place
  localparam int MARKER_RESERVE = 4;

  // Places of a stream's query order. While the last records of frame n wait to be
  // inserted, the order can hold every other query of frames n and n + 1 behind a query
  // of frame n + 1 that waits for the done of frame n, 2 * MATCH_PTS - 1 in all, and an
  // insert still needs MARKER_RESERVE + 2 places free.
  function automatic int order_depth(input int match_pts);
    return 2 * match_pts + MARKER_RESERVE + 2;
  endfunction

  // Frame a is older than frame b, modulo 2^16
  function automatic logic frame_older(input logic [FRAME_NUM_W-1:0] a,
                                       input logic [FRAME_NUM_W-1:0] b);
    logic [FRAME_NUM_W-1:0] diff;
    diff = a - b;
    return diff[FRAME_NUM_W-1];
  endfunction

endpackage
