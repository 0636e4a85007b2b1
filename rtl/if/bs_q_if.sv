// Queue heads of one stream's bs_adm to bs_sched, one FIFO per scale, in deadline order.
// A head stays valid until popped; a popped head is either dispatched or dropped by bs_sched.
// After a pop the next head may take a few cycles to appear.
interface bs_q_if;
  import bs_pkg::*;

  logic [NUM_SCALES-1:0] head_valid;
  bs_point_t             head[NUM_SCALES];
  logic [NUM_SCALES-1:0] pop;

  // Ledger events: a point admitted, and a frame's end token arrived
  logic                  admit;
  logic [FTAG_W-1:0]     admit_frame;
  logic [EPOCH_W-1:0]    admit_epoch;
  logic                  eof;
  logic [FTAG_W-1:0]     eof_frame;
  logic                  sof;
  logic [FTAG_W-1:0]     sof_frame;
  logic [EPOCH_W-1:0]    sof_epoch;

  modport src(
      output head_valid, head, admit, admit_frame, admit_epoch,
      output eof, eof_frame, sof, sof_frame, sof_epoch,
      input pop
  );
  modport dst(
      input head_valid, head, admit, admit_frame, admit_epoch,
      input eof, eof_frame, sof, sof_frame, sof_epoch,
      output pop
  );
endinterface
