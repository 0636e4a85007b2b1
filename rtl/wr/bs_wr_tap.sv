// Matcher tap of the record writer, with every output but the issue pulse from a flop.
module bs_wr_tap
  import bs_pkg::*;
#(
    parameter int NUM_STREAMS = 4
) (
    input logic clk,
    input logic rst_n,

    // Record beat accepted on W
    input logic                  beat_valid,
    input logic [  STREAM_W-1:0] beat_stream,
    input logic [   EPOCH_W-1:0] beat_epoch,
    input logic [    BEAT_W-1:0] beat_num,
    input logic [AXI_DATA_W-1:0] beat_data,

    // Record issued, and record ends and frame done
    input logic [NUM_STREAMS-1:0]                 ring_issue,
    input logic [NUM_STREAMS-1:0]                 ring_commit,
    input logic [NUM_STREAMS-1:0][RING_IDX_W-1:0] prod_idx,
    input logic [NUM_STREAMS-1:0]                 rec_discard,
    input logic [NUM_STREAMS-1:0]                 frame_done,
    input logic [NUM_STREAMS-1:0][    FTAG_W-1:0] frame_done_tag,

    bs_mtap_if.src tap
);

  logic                                   tap_beat_valid;
  logic [   STREAM_W-1:0]                 tap_beat_stream;
  logic [    EPOCH_W-1:0]                 tap_beat_epoch;
  logic [     BEAT_W-1:0]                 tap_beat_num;
  logic [ AXI_DATA_W-1:0]                 tap_beat_data;
  logic [MAX_STREAMS-1:0]                 tap_commit;
  logic [MAX_STREAMS-1:0][RING_IDX_W-1:0] tap_commit_idx;
  logic [MAX_STREAMS-1:0]                 tap_discard;
  logic [MAX_STREAMS-1:0]                 tap_done;
  logic [MAX_STREAMS-1:0][    FTAG_W-1:0] tap_done_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_beat_valid  <= 1'b0;
      tap_beat_stream <= '0;
      tap_beat_epoch  <= '0;
      tap_beat_num    <= '0;
    end else begin
      tap_beat_valid <= beat_valid;
      if (beat_valid) begin
        tap_beat_stream <= beat_stream;
        tap_beat_epoch  <= beat_epoch;
        tap_beat_num    <= beat_num;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      tap_beat_data <= beat_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_commit     <= '0;
      tap_commit_idx <= '0;
      tap_discard    <= '0;
      tap_done       <= '0;
      tap_done_tag   <= '0;
    end else begin
      tap_commit  <= MAX_STREAMS'(ring_commit);
      tap_discard <= MAX_STREAMS'(rec_discard);
      tap_done    <= MAX_STREAMS'(frame_done);
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (ring_commit[k]) begin
          tap_commit_idx[k] <= prod_idx[k];
        end
        if (frame_done[k]) begin
          tap_done_tag[k] <= frame_done_tag[k];
        end
      end
    end
  end

  // The issue pulse leaves in the cycle of the decision, unregistered, because the pick
  // spacing of the arbiter gives the matcher three cycles from that cycle to count it.
  assign tap.issue = MAX_STREAMS'(ring_issue);

  assign tap.beat_valid = tap_beat_valid;
  assign tap.beat_stream = tap_beat_stream;
  assign tap.beat_epoch = tap_beat_epoch;
  assign tap.beat = tap_beat_num;
  assign tap.beat_data = tap_beat_data;
  assign tap.commit = tap_commit;
  assign tap.commit_idx = tap_commit_idx;
  assign tap.discard = tap_discard;
  assign tap.done = tap_done;
  assign tap.done_tag = tap_done_tag;

endmodule
