// Slot numbering, record tags and queue entries of the record writer.
package bs_wr_pkg;
  import bs_pkg::*;

  // Internal arrays cover every stream and slot number, so that any index is in range
  localparam int GSLOT_W = ENGINE_W + SLOT_W;
  localparam int NUM_SLOTS = 1 << GSLOT_W;
  localparam int RAM_ADDR_W = SLOT_W + BEAT_W;
  localparam int MAX_BURSTS = 8;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [ENGINE_W-1:0] engine;
    logic [SLOT_W-1:0]   slot;
    logic [FTAG_W-1:0]   frame;
    logic [EPOCH_W-1:0]  epoch;
    logic                no_room;
  } rec_tag_t;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [FTAG_W-1:0]   frame;
    logic [EPOCH_W-1:0]  epoch;
  } rec_meta_t;

  // A match entry is one beat, and its tag holds only the stream
  typedef struct packed {
    logic              match_entry;
    logic              found;
    rec_tag_t          tag;
    logic [ADDR_W-1:0] addr;
    logic [ADDR_W-1:0] page_next;
    logic              split;
    logic [BEAT_W-1:0] first_beats;
  } aw_entry_t;

  typedef struct packed {
    logic               match_entry;
    logic               found;
    logic               rec_last;
    logic [FTAG_W-1:0]  frame;
    logic [EPOCH_W-1:0] epoch;
  } b_entry_t;

endpackage
