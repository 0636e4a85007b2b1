// Write responses of the record writer. Each stream queues its bursts in AW order, and
// the response to a record's last burst resolves the record as emitted or as a bus
// error. Drops from the issue path share the resolve and slot release outputs, and the
// issue path holds a drop back while a response or a W release uses them. A match
// entry's response commits the entry or fails it, and never resolves a record.
module bs_wr_resp
  import bs_pkg::*;
  import bs_wr_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int NUM_ENGINES = 3,
    parameter int AXI_ID_W = 2
) (
    input logic clk,
    input logic rst_n,

    // Bursts at their AW handshake
    input logic                    aw_hs,
    input logic     [STREAM_W-1:0] aw_stream,
    input b_entry_t                aw_entry,

    input  logic                bvalid,
    output logic                bready,
    input  logic [AXI_ID_W-1:0] bid,
    input  logic [         1:0] bresp,

    // Dropped records and W releases
    input logic                      drop,
    // The room flag of the tag is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input rec_tag_t                  drop_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input bs_reason_e                drop_reason,
    input logic                      w_release,
    input logic       [ENGINE_W-1:0] w_release_engine,
    input logic       [  SLOT_W-1:0] w_release_slot,

    input logic [MAX_STREAMS-1:0] halted,

    output logic                                      b_hs,
    output logic                                      b_resolve,
    output logic        [NUM_STREAMS-1:0]             ring_commit,
    output logic        [NUM_STREAMS-1:0]             ring_bus_error,
    output logic        [NUM_STREAMS-1:0]             rec_discard,
    output logic        [NUM_STREAMS-1:0]             entry_commit,
    output logic        [NUM_STREAMS-1:0]             entry_found,
    output logic        [NUM_STREAMS-1:0]             entry_fail,
    output logic        [MAX_STREAMS-1:0]             b_empty,
    output bs_resolve_t                               resolve,
    output logic                                      resolve_busy,
    output logic        [NUM_STREAMS-1:0]             out_error,
    output logic        [NUM_ENGINES-1:0]             release_valid,
    output logic        [NUM_ENGINES-1:0][SLOT_W-1:0] release_slot
);

  localparam int RESOLVE_LAT = 3;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  logic                          bready_q;
  logic        [   STREAM_W-1:0] b_stream;
  logic                          b_error;
  b_entry_t                      b_entry;
  b_entry_t    [MAX_STREAMS-1:0] b_head;
  logic        [NUM_STREAMS-1:0] b_push;
  logic        [NUM_STREAMS-1:0] b_pop;
  logic        [MAX_STREAMS-1:0] rec_error;
  logic                          b_emitted;
  logic                          b_entry_end;
  logic                          b_entry_ok;
  bs_resolve_t                   resolve_in;
  bs_resolve_t [RESOLVE_LAT-1:0] resolve_pipe;

  // Outstanding bursts per stream, in AW order
  // Handshakes stop as soon as rst_n falls, before the reset edge
  assign bready = bready_q && rst_n;
  assign b_hs = bvalid && bready;
  assign b_stream = STREAM_W'(bid);
  assign b_error = (bresp != RESP_OKAY);

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_bq
    assign b_push[k] = aw_hs && (32'(aw_stream) == k);
    assign b_pop[k]  = b_hs && (32'(b_stream) == k);

    // Unused status outputs of the FIFO are left open
    /* verilator lint_off PINCONNECTEMPTY */
    bs_wr_fifo #(
        .WIDTH($bits(b_entry_t)),
        .DEPTH(MAX_BURSTS)
    ) u_b_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (b_push[k]),
        .push_data(aw_entry),
        .pop      (b_pop[k]),
        .head     (b_head[k]),
        .empty    (b_empty[k]),
        .full     (),
        .count    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  for (genvar k = NUM_STREAMS; k < MAX_STREAMS; k++) begin : g_no_bq
    assign b_head[k]  = '0;
    assign b_empty[k] = 1'b1;
  end

  always_comb begin
    b_entry = b_head[0];
    for (int k = 0; k < MAX_STREAMS; k++) begin
      if (32'(b_stream) == k) begin
        b_entry = b_head[k];
      end
    end
  end

  assign b_resolve = b_hs && b_entry.rec_last;
  assign b_emitted = !(rec_error[b_stream] || b_error || halted[b_stream]);
  assign b_entry_end = b_hs && b_entry.match_entry;
  assign b_entry_ok = !(b_error || halted[b_stream]);

  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      ring_commit[k] = b_resolve && b_emitted && (32'(b_stream) == k);
      ring_bus_error[k] = b_hs && b_error && (32'(b_stream) == k);
      rec_discard[k] = b_resolve && !b_emitted && (32'(b_stream) == k);
      entry_commit[k] = b_entry_end && b_entry_ok && (32'(b_stream) == k);
      entry_found[k] = entry_commit[k] && b_entry.found;
      entry_fail[k] = b_entry_end && !b_entry_ok && (32'(b_stream) == k);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_error <= '0;
      bready_q  <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      if (b_hs && !b_entry.match_entry) begin
        rec_error[b_stream] <= b_entry.rec_last ? 1'b0 : (rec_error[b_stream] || b_error);
      end
    end
  end

  // Record end, three cycles late to line up with the ring fill
  always_comb begin
    resolve_in = '0;
    if (b_resolve) begin
      resolve_in = '{
          valid: 1'b1,
          stream: b_stream,
          frame: b_entry.frame,
          epoch: b_entry.epoch,
          reason: b_emitted ? RSN_EMITTED : RSN_BUS_ERROR
      };
    end else if (drop) begin
      resolve_in = '{
          valid: 1'b1,
          stream: drop_tag.stream,
          frame: drop_tag.frame,
          epoch: drop_tag.epoch,
          reason: drop_reason
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resolve_pipe <= '0;
    end else begin
      resolve_pipe <= {resolve_pipe[RESOLVE_LAT-2:0], resolve_in};
    end
  end

  assign resolve = resolve_pipe[RESOLVE_LAT-1];
  assign resolve_busy = (resolve_pipe != '0) || resolve_in.valid;

  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      out_error[k] = resolve.valid && (32'(resolve.stream) == k)
          && ((resolve.reason == RSN_WINDOW) || (resolve.reason == RSN_BUS_ERROR));
    end
  end

  // Slot release
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_valid <= '0;
      release_slot  <= '0;
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        release_valid[e] <= 1'b0;
        if (w_release && (32'(w_release_engine) == e)) begin
          release_valid[e] <= 1'b1;
          release_slot[e]  <= w_release_slot;
        end else if (drop && (32'(drop_tag.engine) == e)) begin
          release_valid[e] <= 1'b1;
          release_slot[e]  <= drop_tag.slot;
        end
      end
    end
  end

endmodule
