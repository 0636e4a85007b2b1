// Record beats from one engine's bs_norm to bs_wr, beat 0 (header) to beat 8, into the
// record slot reserved at dispatch. No backpressure.
interface bs_rec_if;
  import bs_pkg::*;

  logic                      valid;
  logic [BEAT_W-1:0]         beat;
  logic [AXI_DATA_W-1:0]     data;
  logic [STREAM_W-1:0]       stream;
  logic [FTAG_W-1:0]         frame;
  logic [EPOCH_W-1:0]        epoch;
  logic [SLOT_W-1:0]         slot;

  modport src(output valid, beat, data, stream, frame, epoch, slot);
  modport dst(input valid, beat, data, stream, frame, epoch, slot);
endinterface
