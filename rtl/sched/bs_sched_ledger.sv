// Ledger of admitted points not yet resolved, per stream and frame tag and per stream and
// epoch. It decides when a frame is done and when a stream's output moves to its newest
// epoch, and keeps the newest frame tag for the stale rule.
module bs_sched_ledger
  import bs_pkg::*;
  import bs_sched_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int NUM_ENGINES = 3,
    localparam int NUM_TAGS = 1 << FTAG_W,
    localparam int NUM_EPOCHS = 1 << EPOCH_W
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic        [NUM_STREAMS-1:0]                               admit,
    input  logic        [NUM_STREAMS-1:0][    FTAG_W-1:0]               admit_frame,
    input  logic        [NUM_STREAMS-1:0][   EPOCH_W-1:0]               admit_epoch,
    input  logic        [NUM_STREAMS-1:0]                               eof,
    input  logic        [NUM_STREAMS-1:0][    FTAG_W-1:0]               eof_frame,
    input  logic        [NUM_STREAMS-1:0]                               sof,
    input  logic        [NUM_STREAMS-1:0][    FTAG_W-1:0]               sof_frame,
    input  logic        [NUM_STREAMS-1:0][   EPOCH_W-1:0]               sof_epoch,
    /* verilator lint_off UNUSEDSIGNAL */
    // A drop's stream is its index and its reason does not matter here
    input  bs_resolve_t [NUM_STREAMS-1:0]                               drop,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bs_resolve_t [NUM_ENGINES-1:0]                               eng_resolve,
    input  bs_resolve_t                                                 wr_resolve,
    input  logic        [NUM_STREAMS-1:0]                               match_busy,
    output logic        [NUM_STREAMS-1:0]                               frame_done,
    output logic        [NUM_STREAMS-1:0][    FTAG_W-1:0]               frame_done_tag,
    output logic        [NUM_STREAMS-1:0][   EPOCH_W-1:0]               out_epoch,
    output logic        [NUM_STREAMS-1:0]                               newest_valid,
    output logic        [NUM_STREAMS-1:0][    FTAG_W-1:0]               newest_frame,
    output logic        [NUM_STREAMS-1:0][  NUM_TAGS-1:0][LEDGER_W-1:0] frame_count,
    output logic        [NUM_STREAMS-1:0][NUM_EPOCHS-1:0][LEDGER_W-1:0] epoch_count
);

  localparam int EVENTS = NUM_ENGINES + 1;
  localparam int EVT_W = $clog2(EVENTS + 2);

  // Frames four apart share a tag, so a tag can have more than one frame waiting for its
  // count to reach 0 when records are held back for a long time. Each waiting end of frame
  // is counted, and each is reported once the shared count is 0.
  localparam int PEND_W = LEDGER_PEND_W;

  logic [NUM_STREAMS-1:0][NUM_TAGS-1:0][PEND_W-1:0] eof_pending;
  logic [NUM_STREAMS-1:0][EPOCH_W-1:0] newest_epoch;
  bs_resolve_t [EVENTS-1:0] ends;

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      ends[e] = eng_resolve[e];
    end
    ends[NUM_ENGINES] = wr_resolve;
  end

  // Resolutions that match a stream and a tag or epoch, the stream's own drop included
  function automatic logic [EVT_W-1:0] count_frame(
      input bs_resolve_t [EVENTS-1:0] list, input logic own_valid,
      input logic [FTAG_W-1:0] own_frame, input logic [STREAM_W-1:0] stream,
      input logic [FTAG_W-1:0] tag);
    logic [EVT_W-1:0] total;
    total = EVT_W'(own_valid && (own_frame == tag));
    for (int i = 0; i < EVENTS; i++) begin
      total = total + EVT_W'(list[i].valid && (list[i].stream == stream) && (list[i].frame == tag));
    end
    return total;
  endfunction

  function automatic logic [EVT_W-1:0] count_epoch(
      input bs_resolve_t [EVENTS-1:0] list, input logic own_valid,
      input logic [EPOCH_W-1:0] own_epoch, input logic [STREAM_W-1:0] stream,
      input logic [EPOCH_W-1:0] epoch);
    logic [EVT_W-1:0] total;
    total = EVT_W'(own_valid && (own_epoch == epoch));
    for (int i = 0; i < EVENTS; i++) begin
      total = total + EVT_W'(list[i].valid && (list[i].stream == stream) &&
                             (list[i].epoch == epoch));
    end
    return total;
  endfunction

  // Counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_count <= '0;
      epoch_count <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        for (int t = 0; t < NUM_TAGS; t++) begin
          frame_count[k][t] <= frame_count[k][t] +
              LEDGER_W'(admit[k] && (admit_frame[k] == FTAG_W'(t))) -
              LEDGER_W'(count_frame(ends, drop[k].valid, drop[k].frame, STREAM_W'(k), FTAG_W'(t)));
        end
        for (int p = 0; p < NUM_EPOCHS; p++) begin
          epoch_count[k][p] <= epoch_count[k][p] +
              LEDGER_W'(admit[k] && (admit_epoch[k] == EPOCH_W'(p))) -
              LEDGER_W'(count_epoch(ends, drop[k].valid, drop[k].epoch, STREAM_W'(k), EPOCH_W'(p)));
        end
      end
    end
  end

  // Frame done, lowest tag first when several are done at once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eof_pending    <= '0;
      frame_done     <= '0;
      frame_done_tag <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        logic found;
        logic [NUM_TAGS-1:0] taken;
        found = 1'b0;
        taken = '0;
        frame_done[k] <= 1'b0;
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (!found && (eof_pending[k][t] != '0) && (frame_count[k][t] == '0)) begin
            found = 1'b1;
            taken[t] = 1'b1;
            frame_done[k] <= 1'b1;
            frame_done_tag[k] <= FTAG_W'(t);
          end
        end
        for (int t = 0; t < NUM_TAGS; t++) begin
          eof_pending[k][t] <= eof_pending[k][t] - PEND_W'(taken[t]) +
              PEND_W'(eof[k] && (eof_frame[k] == FTAG_W'(t)));
        end
      end
    end
  end

  // Output epoch and newest frame. The epoch also waits for the matcher to let go of the
  // records of the older settings, because their match entries use the old match ring.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      newest_valid <= '0;
      newest_frame <= '0;
      newest_epoch <= '0;
      out_epoch <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        logic drained;
        drained = 1'b1;
        for (int p = 0; p < NUM_EPOCHS; p++) begin
          if ((EPOCH_W'(p) != newest_epoch[k]) && (epoch_count[k][p] != '0)) begin
            drained = 1'b0;
          end
        end
        if (drained && !match_busy[k]) begin
          out_epoch[k] <= newest_epoch[k];
        end
        if (sof[k]) begin
          newest_valid[k] <= 1'b1;
          newest_frame[k] <= sof_frame[k];
          newest_epoch[k] <= sof_epoch[k];
        end
      end
    end
  end

endmodule
