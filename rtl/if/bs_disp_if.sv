// Dispatch from bs_sched to one engine, and the engine's progress back.
// A dispatch is a one-cycle pulse and is only given while ready is high.
// sii_done and haar_done pulse when the point's last read of that ring has returned;
// haar_done releases the point's claim. An aborted point pulses haar_done too, and abort_valid
// returns its record slot.
interface bs_disp_if;
  import bs_pkg::*;

  logic                valid;
  bs_point_t           point;
  logic                upright;
  logic [SLOT_W-1:0]   slot;

  logic                ready;
  logic                sii_done;
  logic [STREAM_W-1:0] sii_stream;
  logic [SCALE_W-1:0]  sii_scale;
  logic                haar_done;
  logic [STREAM_W-1:0] haar_stream;
  logic [SCALE_W-1:0]  haar_scale;
  logic                busy;
  logic                abort_valid;
  logic [SLOT_W-1:0]   abort_slot;

  modport sched(
      output valid, point, upright, slot,
      input ready, sii_done, sii_stream, sii_scale, haar_done, haar_stream, haar_scale, busy,
      input abort_valid, abort_slot
  );
  modport eng(
      input valid, point, upright, slot,
      output ready, sii_done, sii_stream, sii_scale, haar_done, haar_stream, haar_scale, busy,
      output abort_valid, abort_slot
  );
endinterface
