// Record beats from bs_wr to bs_match as they leave on the W channel, and the end of every
// record that left, per stream in ring order, with frame done behind the commits. The
// writer picks a record only while the matcher has a pending place for it (room), and
// reserves that place when the record is issued.
interface bs_mtap_if;
  import bs_pkg::*;

  // Pending places: a record issued past the address check, and room for one more
  logic [MAX_STREAMS-1:0]                   issue;
  logic [MAX_STREAMS-1:0]                   room;

  // Record beats, beat 0 (header) to beat 8, in the order they are sent
  logic                                     beat_valid;
  logic [STREAM_W-1:0]                      beat_stream;
  logic [EPOCH_W-1:0]                       beat_epoch;
  logic [BEAT_W-1:0]                        beat;
  logic [AXI_DATA_W-1:0]                    beat_data;

  // Ends of records whose beats were sent: commit (producer index advanced) or discard
  logic [MAX_STREAMS-1:0]                   commit;
  logic [MAX_STREAMS-1:0][RING_IDX_W-1:0]   commit_idx;
  logic [MAX_STREAMS-1:0]                   discard;

  // Frame done of the ledger, with the frame's tag
  logic [MAX_STREAMS-1:0]                   done;
  logic [MAX_STREAMS-1:0][FTAG_W-1:0]       done_tag;

  modport src(
      input room,
      output issue,
      output beat_valid, beat_stream, beat_epoch, beat, beat_data,
      output commit, commit_idx, discard, done, done_tag
  );
  modport dst(
      output room,
      input issue,
      input beat_valid, beat_stream, beat_epoch, beat, beat_data,
      input commit, commit_idx, discard, done, done_tag
  );
endinterface
