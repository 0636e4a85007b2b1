// Match rings between bs_regs and bs_wr: consumer writes, ring state and entry events.
// Events are one-cycle pulses per stream.
interface bs_mring_if;
  import bs_pkg::*;

  logic [MAX_STREAMS-1:0]                 cons_wr;
  logic [MAX_STREAMS-1:0][RING_IDX_W-1:0] cons_wr_idx;
  logic [MAX_STREAMS-1:0][EPOCH_W-1:0]    cons_wr_epoch;

  logic [MAX_STREAMS-1:0][RING_IDX_W-1:0] prod_idx;
  logic [MAX_STREAMS-1:0][RING_IDX_W-1:0] cons_idx;
  logic [MAX_STREAMS-1:0][EPOCH_W-1:0]    ring_epoch;
  logic [MAX_STREAMS-1:0][RING_IDX_W:0]   fill;
  logic [MAX_STREAMS-1:0]                 full;

  // Entry written (OKAY), written with a match, dropped by a full ring, by the window,
  // and dropped or refused while the stream's output is halted by a bus error
  logic [MAX_STREAMS-1:0]                 written;
  logic [MAX_STREAMS-1:0]                 found;
  logic [MAX_STREAMS-1:0]                 drop_full;
  logic [MAX_STREAMS-1:0]                 drop_window;
  logic [MAX_STREAMS-1:0]                 drop_bus;

  modport wr(
      input cons_wr, cons_wr_idx, cons_wr_epoch,
      output prod_idx, cons_idx, ring_epoch, fill, full,
      output written, found, drop_full, drop_window, drop_bus
  );
  modport regs(
      output cons_wr, cons_wr_idx, cons_wr_epoch,
      input prod_idx, cons_idx, ring_epoch, fill, full,
      input written, found, drop_full, drop_window, drop_bus
  );
endinterface
