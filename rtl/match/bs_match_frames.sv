// Frame regions of every stream and the frame dones. A frame takes a free region of its
// stream at its first stored record, and the region goes back to be cleared when the done
// marker of the frame after it leaves the query order. After a change of the
// stream's output epoch none of its regions is current. A frame done is taken in
// frame order, once no committed record of that frame number is still before or in the
// insert stage, and becomes a done marker for the query order. The done comes from the
// ledger, or from a commit two or more frames later.
module bs_match_frames
  import bs_pkg::*;
  import bs_match_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int MAX_WIDTH = 1280,
    parameter int MAX_HEIGHT = 800,
    localparam int BUCKET_W = bucket_y_w(MAX_HEIGHT) + bucket_x_w(MAX_WIDTH),
    localparam int HR_ADDR_W = MREGION_W + BUCKET_W
) (
    input logic clk,
    input logic rst_n,

    // Output epoch of the ledger
    input logic [NUM_STREAMS-1:0][EPOCH_W-1:0] out_epoch,

    // Capture: commits, committed keypoints in the pending queue and frame dones
    input logic [NUM_STREAMS-1:0]                                  commit_valid,
    input logic [NUM_STREAMS-1:0][FRAME_NUM_W-1:0]                 commit_frame,
    input logic [NUM_STREAMS-1:0][PEND_DEPTH-1:0]                  queued,
    input logic [NUM_STREAMS-1:0][PEND_DEPTH-1:0][FRAME_NUM_W-1:0] queued_frame,
    input logic [NUM_STREAMS-1:0]                                  done_evt,
    input logic [NUM_STREAMS-1:0][    FTAG_W-1:0]                  done_tag,

    // Insert stage: slot taken, record not stored, insert finished
    input logic                                    rsv_valid,
    input logic [   STREAM_W-1:0]                  rsv_stream,
    input logic [  MREGION_W-1:0]                  rsv_region,
    input logic                                    rsv_take,
    input logic [FRAME_NUM_W-1:0]                  rsv_frame,
    input logic [    EPOCH_W-1:0]                  rsv_epoch,
    input logic                                    ns_valid,
    input logic [   STREAM_W-1:0]                  ns_stream,
    input logic [FRAME_NUM_W-1:0]                  ns_frame,
    input logic [            1:0]                  flight_valid,
    input logic [            1:0][   STREAM_W-1:0] flight_stream,
    input logic [            1:0][FRAME_NUM_W-1:0] flight_frame,
    input logic [NUM_STREAMS-1:0]                  ins_head_write,

    // Query order: release at a done marker, and the marker push
    input  logic                   release_valid,
    input  logic [   STREAM_W-1:0] release_stream,
    input  logic [FRAME_NUM_W-1:0] release_frame,
    output logic                   marker_valid,
    output logic [   STREAM_W-1:0] marker_stream,
    output logic [FRAME_NUM_W-1:0] marker_frame,
    input  logic                   marker_ack,

    // State
    output region_t [NUM_STREAMS-1:0][MATCH_REGIONS-1:0] regions,
    output logic    [NUM_STREAMS-1:0][  FRAME_NUM_W-1:0] next_done,
    output logic    [NUM_STREAMS-1:0][  FRAME_NUM_W-1:0] next_marker,

    // Head clearing
    output logic [NUM_STREAMS-1:0]                clr_en,
    output logic [NUM_STREAMS-1:0][HR_ADDR_W-1:0] clr_addr
);

  localparam int NUM_TAGS = 1 << FTAG_W;
  localparam int PENDING_W = DONE_PENDING_W;

  logic [NUM_STREAMS-1:0][  EPOCH_W-1:0]                epoch_seen;
  logic [NUM_STREAMS-1:0]                               epoch_moved;
  logic [NUM_STREAMS-1:0]                               frame_waits;
  logic [NUM_STREAMS-1:0][ NUM_TAGS-1:0][PENDING_W-1:0] pending_done;
  logic [NUM_STREAMS-1:0]                               commit_seen;
  logic [NUM_STREAMS-1:0][FRAME_NUM_W-1:0]              commit_last;
  logic [NUM_STREAMS-1:0]                               commit_ahead;
  logic [NUM_STREAMS-1:0]                               can_take;
  logic [NUM_STREAMS-1:0]                               take;
  logic [NUM_STREAMS-1:0]                               took;
  logic [   STREAM_W-1:0]                               take_turn;

  logic [NUM_STREAMS-1:0]                               clr_active;
  logic [NUM_STREAMS-1:0][MREGION_W-1:0]                clr_region;
  logic [NUM_STREAMS-1:0][ BUCKET_W-1:0]                clr_bucket;

  // Committed records of the frame next to be done that have not passed the insert stage.
  // We compare whole frame numbers, because after a long write stall the records of frame
  // n + 4 can wait for a region that only the done of frame n releases.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_waits <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        logic waits;
        waits = 1'b0;
        for (int p = 0; p < PEND_DEPTH; p++) begin
          if (queued[k][p] && (queued_frame[k][p] == next_done[k])) begin
            waits = 1'b1;
          end
        end
        for (int i = 0; i < 2; i++) begin
          if (flight_valid[i] && (32'(flight_stream[i]) == k)
              && (flight_frame[i] == next_done[k])) begin
            waits = 1'b1;
          end
        end
        frame_waits[k] <= waits;
      end
    end
  end

  // Every record of frame n comes before the first record of frame n + 2 (Load contract),
  // so a commit of frame n + 2 or later shows that frame n is complete. We keep the newest
  // frame committed, not the latest, because the first record of frame n + 1 can commit
  // after a record of frame n + 2. We take its done
  // then without waiting for the ledger, whose count of frame n also holds the points of
  // frame n + 4. After a long write stall those can be records that the writer holds back
  // until this frame's region is released, and waiting for them would never end.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_seen  <= '0;
      commit_ahead <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        logic [FRAME_NUM_W-1:0] gap;
        if (commit_valid[k] && (!commit_seen[k] || frame_older(commit_last[k], commit_frame[k])))
        begin
          commit_seen[k] <= 1'b1;
          commit_last[k] <= commit_frame[k];
        end else if (take[k] && (next_done[k] == commit_last[k])) begin
          commit_seen[k] <= 1'b0;
        end
        gap = commit_last[k] - next_done[k];
        commit_ahead[k] <= commit_seen[k] && !gap[FRAME_NUM_W-1] && (gap > FRAME_NUM_W'(1));
      end
    end
  end

  // Frame dones, taken in frame order. The count of a tag goes below zero while dones
  // taken early wait for their own from the ledger.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_done <= '0;
      next_done    <= '0;
      can_take     <= '0;
      took         <= '0;
    end else begin
      took <= take;
      for (int k = 0; k < NUM_STREAMS; k++) begin
        logic [FTAG_W-1:0] tag;
        tag = next_done[k][FTAG_W-1:0];
        for (int t = 0; t < NUM_TAGS; t++) begin
          pending_done[k][t] <= pending_done[k][t]
              + PENDING_W'(done_evt[k] && (32'(done_tag[k]) == t))
              - PENDING_W'(take[k] && (32'(tag) == t));
        end
        if (take[k]) begin
          next_done[k] <= next_done[k] + 1'b1;
        end

        // frame_waits and commit_ahead lag next_done by a cycle, so a take also blocks the
        // cycle after it
        can_take[k] <= !take[k] && !took[k] && !frame_waits[k]
            && (($signed(pending_done[k][tag]) > 0) || commit_ahead[k]);
      end
    end
  end

  // One marker at a time, streams in turn
  always_comb begin
    logic [NUM_STREAMS-1:0] first;
    first = '0;
    for (int i = NUM_STREAMS - 1; i >= 0; i--) begin
      if (can_take[(int'(take_turn)+i)%NUM_STREAMS]) begin
        first = '0;
        first[(int'(take_turn)+i)%NUM_STREAMS] = 1'b1;
      end
    end
    take = (!marker_valid || marker_ack) ? first : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_valid <= 1'b0;
      take_turn    <= '0;
    end else begin
      if (take != '0) begin
        marker_valid <= 1'b1;
      end else if (marker_ack) begin
        marker_valid <= 1'b0;
      end
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (take[k]) begin
          take_turn <= STREAM_W'((k + 1) % NUM_STREAMS);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (take[k]) begin
        marker_stream <= STREAM_W'(k);
        marker_frame  <= next_done[k];
      end
    end
  end

  // Frame of the next marker to enter each stream's query order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_marker <= '0;
    end else if (marker_ack) begin
      next_marker[marker_stream] <= marker_frame + 1'b1;
    end
  end

  // Output epoch changes. The ledger moves the epoch one step per arm and only while the
  // matcher holds no record of the stream, so every arm shows here as a change.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_seen <= '0;
    end else begin
      epoch_seen <= out_epoch;
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      epoch_moved[k] = (out_epoch[k] != epoch_seen[k]);
    end
  end

  // Region table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        for (int r = 0; r < MATCH_REGIONS; r++) begin
          regions[k][r].state   <= REGION_CLEAR;
          regions[k][r].current <= 1'b0;
          regions[k][r].cut     <= 1'b0;
          regions[k][r].count   <= '0;
        end
      end
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        for (int r = 0; r < MATCH_REGIONS; r++) begin
          logic held;
          held = (regions[k][r].state == REGION_HELD);

          // Records not stored mark their frame cut
          if (held && ns_valid && (32'(ns_stream) == k)
              && (regions[k][r].frame_num == ns_frame)) begin
            regions[k][r].cut <= 1'b1;
          end

          // Frames of older settings
          if (epoch_moved[k]) begin
            regions[k][r].current <= 1'b0;
          end

          // Slot reserved by the insert stage
          if (rsv_valid && (32'(rsv_stream) == k) && (32'(rsv_region) == r)) begin
            if (rsv_take) begin
              regions[k][r].state     <= REGION_HELD;
              regions[k][r].frame_num <= rsv_frame;
              regions[k][r].epoch     <= rsv_epoch;
              regions[k][r].current   <= 1'b1;
              regions[k][r].count     <= MCOUNT_W'(1);
              regions[k][r].cut       <= 1'b0;
            end else begin
              regions[k][r].count <= regions[k][r].count + 1'b1;
            end
          end

          // Release at the done marker of a later frame
          if (held && release_valid && (32'(release_stream) == k) && frame_older(
                  regions[k][r].frame_num, release_frame
              )) begin
            regions[k][r].state <= REGION_CLEAR;
          end

          // Clear finished
          if (clr_active[k] && (32'(clr_region[k]) == r) && (clr_bucket[k] == '1)
              && !ins_head_write[k]) begin
            regions[k][r].state <= REGION_FREE;
          end
        end
      end
    end
  end

  // Head clearing, one region of a stream at a time, giving way to insert writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clr_active <= '0;
      clr_region <= '0;
      clr_bucket <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (clr_active[k]) begin
          if (!ins_head_write[k]) begin
            clr_bucket[k] <= clr_bucket[k] + 1'b1;
            if (clr_bucket[k] == '1) begin
              clr_active[k] <= 1'b0;
            end
          end
        end else begin
          for (int r = MATCH_REGIONS - 1; r >= 0; r--) begin
            if (regions[k][r].state == REGION_CLEAR) begin
              clr_active[k] <= 1'b1;
              clr_region[k] <= MREGION_W'(r);
              clr_bucket[k] <= '0;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      clr_en[k]   = clr_active[k] && !ins_head_write[k];
      clr_addr[k] = {clr_region[k], clr_bucket[k]};
    end
  end

endmodule
