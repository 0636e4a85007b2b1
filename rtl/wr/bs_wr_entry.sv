// Match entry path of the writer. The matcher holds an entry stable until ready, so the
// path forms its address and checks its window on the entry in place, and takes it only
// when the entry is pushed into the AW queue or dropped. Records and entries take turns at
// that push, and each stream's entry ends, written, dropped or failed, are sent in order.
module bs_wr_entry
  import bs_pkg::*;
#(
    parameter int NUM_STREAMS = 4
) (
    input logic clk,
    input logic rst_n,

    // Entries from the matcher
    input  logic                mentry_valid,
    input  logic [STREAM_W-1:0] mentry_stream,
    output logic                mentry_ready,

    // Match rings and windows
    input logic [MAX_STREAMS-1:0][RING_IDX_W-1:0] alloc_slot,
    input logic [MAX_STREAMS-1:0][    ADDR_W-1:0] match_base,
    input logic [MAX_STREAMS-1:0][    ADDR_W-1:0] win_base,
    input logic [MAX_STREAMS-1:0][    ADDR_W-1:0] win_limit,
    input logic [MAX_STREAMS-1:0]                 room,
    input logic [MAX_STREAMS-1:0]                 halted,

    // Push into the AW queue, shared with records
    input  logic                aw_full,
    input  logic                data_full,
    input  logic                rec_push_req,
    output logic                entry_req,
    output logic                rec_hold,
    output logic                entry_push,
    output logic [STREAM_W-1:0] entry_stream,
    output logic [  ADDR_W-1:0] entry_addr,
    output logic [NUM_STREAMS-1:0] ring_issue,

    // Responses to entry bursts
    input logic [NUM_STREAMS-1:0] entry_commit,
    input logic [NUM_STREAMS-1:0] entry_found,
    input logic [NUM_STREAMS-1:0] entry_fail,

    // Entry events, one cycle after the decision or the response
    output logic [NUM_STREAMS-1:0] written,
    output logic [NUM_STREAMS-1:0] found,
    output logic [NUM_STREAMS-1:0] drop_full,
    output logic [NUM_STREAMS-1:0] drop_window,
    output logic [NUM_STREAMS-1:0] drop_bus,
    output logic [NUM_STREAMS-1:0] ended,
    output logic [NUM_STREAMS-1:0] error,
    output logic                   busy
);

  localparam int OPEN_W = 4;

  typedef enum logic [1:0] {
    DROP_NONE,
    DROP_BUS,
    DROP_WINDOW,
    DROP_FULL
  } drop_e;

  logic                                   path_busy;
  logic                                   capture;
  logic                                   e1_valid;
  logic            [      STREAM_W-1:0]   e1_stream;
  logic            [    RING_IDX_W-1:0]   e1_slot;
  logic                                   e2_valid;
  logic            [      STREAM_W-1:0]   e2_stream;
  logic            [        ADDR_W-1:0]   e2_addr;
  logic                                   e3_valid;
  logic            [      STREAM_W-1:0]   e3_stream;
  logic            [        ADDR_W-1:0]   e3_addr;
  logic            [          ADDR_W:0]   e3_end;
  logic                                   e3_low_ok;
  logic                                   e4_valid;
  logic            [      STREAM_W-1:0]   e4_stream;
  logic            [        ADDR_W-1:0]   e4_addr;
  logic                                   e4_low_ok;
  logic                                   e4_high_ok;

  drop_e                                  drop;
  logic                                   push_req;
  logic                                   drop_go;
  logic                                   decide_go;
  logic                                   entry_turn;
  logic            [   MAX_STREAMS-1:0][OPEN_W-1:0] open;
  logic            [   MAX_STREAMS-1:0]             answered;

  // Address and window, one entry at a time
  assign path_busy = e1_valid || e2_valid || e3_valid || e4_valid;
  assign capture = mentry_valid && !path_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e1_valid <= 1'b0;
      e2_valid <= 1'b0;
      e3_valid <= 1'b0;
      e4_valid <= 1'b0;
    end else begin
      e1_valid <= capture;
      e2_valid <= e1_valid;
      e3_valid <= e2_valid;
      e4_valid <= e3_valid || (e4_valid && !decide_go);
    end
  end

  always_ff @(posedge clk) begin
    // Ring slot of the stream's next index
    if (capture) begin
      e1_stream <= mentry_stream;
      e1_slot   <= alloc_slot[mentry_stream];
    end

    // Address, base plus 16 bytes per slot
    if (e1_valid) begin
      e2_stream <= e1_stream;
      e2_addr   <= match_base[e1_stream] + ADDR_W'({e1_slot, 4'h0});
    end

    // End address and lower window bound
    if (e2_valid) begin
      e3_stream <= e2_stream;
      e3_addr   <= e2_addr;
      e3_end    <= (ADDR_W + 1)'(e2_addr) + (ADDR_W + 1)'(MATCH_ENTRY_BYTES);
      e3_low_ok <= (e2_addr >= win_base[e2_stream]);
    end

    // Upper window bound
    if (e3_valid) begin
      e4_stream  <= e3_stream;
      e4_addr    <= e3_addr;
      e4_low_ok  <= e3_low_ok;
      e4_high_ok <= (e3_end <= (ADDR_W + 1)'(win_limit[e3_stream]));
    end
  end

  // Decision. A drop waits until the stream's issued entries have their responses, so
  // that the ends of a stream's entries leave in order.
  always_comb begin
    drop = DROP_NONE;
    if (halted[e4_stream]) begin
      drop = DROP_BUS;
    end else if (!(e4_low_ok && e4_high_ok)) begin
      drop = DROP_WINDOW;
    end else if (!room[e4_stream]) begin
      drop = DROP_FULL;
    end
  end

  assign push_req = e4_valid && (drop == DROP_NONE) && !aw_full && !data_full;
  assign drop_go = e4_valid && (drop != DROP_NONE) && (open[e4_stream] == '0);

  // Records and entries take turns when both wait to push
  assign entry_req = push_req;
  assign rec_hold = push_req && entry_turn;
  assign entry_push = push_req && (entry_turn || !rec_push_req);
  assign decide_go = entry_push || drop_go;
  assign mentry_ready = rst_n && decide_go;

  assign entry_stream = e4_stream;
  assign entry_addr = e4_addr;

  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      ring_issue[k] = entry_push && (32'(e4_stream) == k);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_turn <= 1'b0;
    end else if (entry_push) begin
      entry_turn <= 1'b0;
    end else if (rec_push_req) begin
      entry_turn <= 1'b1;
    end
  end

  // Entries issued and not yet answered, per stream
  always_comb begin
    answered = '0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      answered[k] = entry_commit[k] || entry_fail[k];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= '0;
    end else begin
      for (int k = 0; k < MAX_STREAMS; k++) begin
        open[k] <= open[k] + OPEN_W'(entry_push && (32'(e4_stream) == k)) - OPEN_W'(answered[k]);
      end
    end
  end

  // Events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written     <= '0;
      found       <= '0;
      drop_full   <= '0;
      drop_window <= '0;
      drop_bus    <= '0;
      ended       <= '0;
      error       <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        logic dropped;
        dropped = drop_go && (32'(e4_stream) == k);
        written[k] <= entry_commit[k];
        found[k] <= entry_found[k];
        drop_full[k] <= dropped && (drop == DROP_FULL);
        drop_window[k] <= dropped && (drop == DROP_WINDOW);
        drop_bus[k] <= entry_fail[k] || (dropped && (drop == DROP_BUS));
        ended[k] <= entry_commit[k] || entry_fail[k] || dropped;
        error[k] <= entry_fail[k] || (dropped && (drop != DROP_FULL));
      end
    end
  end

  assign busy = path_busy || (open != '0) || (ended != '0);

endmodule
