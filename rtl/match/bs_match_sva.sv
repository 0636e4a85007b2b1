// Checker of the matcher's table side: pending places, ends of the captured records, entry
// order, walks in the previous frame's region, head clearing, query gating and the queues.
module bs_match_sva
  import bs_pkg::*;
  import bs_match_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int MATCH_PTS = 2560,
    parameter int ER_ADDR_W = 13,
    parameter int HR_ADDR_W = 13,
    localparam int QDEPTH = order_depth(MATCH_PTS),
    localparam int PTR_W = PEND_PLACE_W + 1,
    localparam int QCOUNT_W = $clog2(QDEPTH + 1)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                halt,
    input logic                                idle,
    input logic [NUM_STREAMS-1:0][EPOCH_W-1:0] out_epoch,

    // The checker looks at the region field of the head addresses and at some fields of
    // the queries and regions only
    /* verilator lint_off UNUSEDSIGNAL */

    // Tap as registered by the capture, and entries
    input logic            [NUM_STREAMS-1:0]                 issue,
    input logic                                              beat_valid,
    input logic            [   STREAM_W-1:0]                 beat_stream,
    input logic            [    EPOCH_W-1:0]                 beat_epoch,
    input logic            [     BEAT_W-1:0]                 beat,
    input logic            [NUM_STREAMS-1:0]                 commit,
    input logic            [NUM_STREAMS-1:0][RING_IDX_W-1:0] commit_idx,
    input logic            [NUM_STREAMS-1:0]                 discard,
    input logic            [NUM_STREAMS-1:0]                 ended,
    input logic                                              entry_valid,
    input logic                                              entry_ready,
    input logic            [   STREAM_W-1:0]                 entry_stream,
    input bs_match_entry_t                                   entry,

    // Capture
    input logic                              take_place,
    input logic [NUM_STREAMS-1:0]            end_valid,
    input logic [NUM_STREAMS-1:0]            ins_not_stored,
    input logic [NUM_STREAMS-1:0]            match_busy,
    input logic [NUM_STREAMS-1:0][PTR_W-1:0] pend_rd,
    input logic [NUM_STREAMS-1:0][PTR_W-1:0] pend_mark,
    input logic [NUM_STREAMS-1:0][PTR_W-1:0] pend_wr,
    input logic [NUM_STREAMS-1:0][PTR_W-1:0] places,
    input logic [NUM_STREAMS-1:0]            room,
    input logic [NUM_STREAMS-1:0]            pop,

    // Regions and dones
    input region_t [NUM_STREAMS-1:0][MATCH_REGIONS-1:0]                     regions,
    input logic    [NUM_STREAMS-1:0][  FRAME_NUM_W-1:0]                     next_done,
    input logic    [NUM_STREAMS-1:0][              3:0][DONE_PENDING_W-1:0] pending_done,
    input logic    [NUM_STREAMS-1:0]                                        done_take,
    input logic    [NUM_STREAMS-1:0]                                        done_evt,
    input logic    [NUM_STREAMS-1:0][       FTAG_W-1:0]                     done_tag,
    input logic    [NUM_STREAMS-1:0]                                        commit_valid,
    input logic    [NUM_STREAMS-1:0][  FRAME_NUM_W-1:0]                     commit_frame,
    input logic    [NUM_STREAMS-1:0][   PEND_DEPTH-1:0]                     queued,
    input logic    [NUM_STREAMS-1:0][   PEND_DEPTH-1:0][   FRAME_NUM_W-1:0] queued_frame,
    input logic    [            1:0]                                        flight_valid,
    input logic    [            1:0][     STREAM_W-1:0]                     flight_stream,
    input logic    [            1:0][  FRAME_NUM_W-1:0]                     flight_frame,
    input logic                                                             marker_valid,
    input logic                                                             marker_ack,
    input logic    [   STREAM_W-1:0]                                        marker_stream,
    input logic    [NUM_STREAMS-1:0][  FRAME_NUM_W-1:0]                     next_marker,

    // Region takes, records not stored and query pushes of the insert stage
    input logic                   rsv_valid,
    input logic [   STREAM_W-1:0] rsv_stream,
    input logic [  MREGION_W-1:0] rsv_region,
    input logic                   rsv_take,
    input logic [FRAME_NUM_W-1:0] rsv_frame,
    input logic                   ns_valid,
    input logic [   STREAM_W-1:0] ns_stream,
    input logic [FRAME_NUM_W-1:0] ns_frame,
    input logic                   push_valid,
    input logic [   STREAM_W-1:0] push_stream,
    input logic [  MREGION_W-1:0] push_region,

    // Order
    input logic [NUM_STREAMS-1:0][QCOUNT_W-1:0] order_count,
    input logic                                 order_fetch,
    input logic [   STREAM_W-1:0]               order_fetch_stream,
    input logic                                 order_write,
    input logic [   STREAM_W-1:0]               order_write_stream,

    // Compare engine
    input logic                   q_valid,
    input logic                   q_ready,
    input query_t                 q,
    input logic                   walking,
    input logic                   er_en,
    input logic   [ STREAM_W-1:0] er_stream,
    input logic   [ER_ADDR_W-1:0] er_addr,
    input logic                   hr_en,
    input logic   [ STREAM_W-1:0] hr_stream,
    input logic   [HR_ADDR_W-1:0] hr_addr,

    // Insert stage
    input logic                                  ins_hr_en,
    input logic [   STREAM_W-1:0]                ins_hr_stream,
    input logic [  HR_ADDR_W-1:0]                ins_hr_addr,
    input logic [NUM_STREAMS-1:0]                ins_hw_en,
    input logic [NUM_STREAMS-1:0]                clr_en,
    input logic [NUM_STREAMS-1:0][HR_ADDR_W-1:0] clr_addr
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int HELD_W = 16;
  localparam int DONE_LOOK_BACK = 16;
  localparam int REGION_LSB = HR_ADDR_W - MREGION_W;

  // Tap rules the unit relies on
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_tap
    a_one_end :
    assert property (@(posedge clk) disable iff (!rst_n) !(commit[k] && discard[k]));
  end

  // Pending places. Reservations are counted from the registered issue pulses, so room in
  // cycle t covers every issue on the tap up to cycle t - 2. A beat 0 comes after the issue
  // of its record, and the writer issues a record only while its stream has room, so a
  // beat 0 of a matching record always finds a free place.
  logic [NUM_STREAMS-1:0][PTR_W-1:0] reserved;
  logic [NUM_STREAMS-1:0]            first_beat;

  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      first_beat[k] = beat_valid && (beat == '0) && (32'(beat_stream) == k);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        reserved[k] <= reserved[k] + PTR_W'(issue[k]) - PTR_W'(first_beat[k]);
      end
    end
  end

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_places
    logic [PTR_W-1:0] taken_places;
    logic [  PTR_W:0] used;
    assign taken_places = pend_wr[k] - pend_rd[k];
    assign used = (PTR_W + 1)'(taken_places) + (PTR_W + 1)'(reserved[k]);

    a_places :
    assert property (@(posedge clk) disable iff (!rst_n) (PTR_W + 1)'(places[k]) == used);

    a_room_free :
    assert property (@(posedge clk) disable iff (!rst_n) room[k] |-> 32'(used) < PEND_DEPTH);

    a_issue_room :
    assert property (@(posedge clk) disable iff (!rst_n) issue[k] |-> 32'(used) < PEND_DEPTH);

    a_beat_reserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        first_beat[k] |-> reserved[k] != '0 || issue[k]);

    a_beat_place :
    assert property (@(posedge clk) disable iff (!rst_n)
        first_beat[k] && take_place |-> 32'(taken_places) < PEND_DEPTH);
  end

  // Output epochs. The ledger moves a stream's epoch one step per arm and only while the
  // matcher holds none of its records, and the writer sends only records of that epoch.
  // The epoch before is 0 in a reset cycle, which is what the ledger leaves after a reset
  // of any length, so that a one-cycle reset does not read as a step.
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_epoch
    logic [EPOCH_W-1:0] epoch_before;

    always_ff @(posedge clk) epoch_before <= rst_n ? out_epoch[k] : '0;

    a_epoch_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_epoch[k] != epoch_before |-> out_epoch[k] == epoch_before + 1'b1);

    a_epoch_idle :
    assert property (@(posedge clk) disable iff (!rst_n) match_busy[k] |=> $stable(out_epoch[k]));

    a_beat_epoch :
    assert property (@(posedge clk) disable iff (!rst_n) first_beat[k] |-> beat_epoch == epoch_before);
  end

  // Records in flight on one stream are all captured or all left alone
  logic [NUM_STREAMS-1:0][HELD_W-1:0] in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        in_flight[k] <= in_flight[k] + HELD_W'(beat_valid && (beat == '0) && (32'(beat_stream) == k))
            - HELD_W'(commit[k] || discard[k]);
      end
    end
  end

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_uniform
    logic [PTR_W-1:0] unmarked;
    assign unmarked = pend_wr[k] - pend_mark[k];

    a_uniform_capture :
    assert property (@(posedge clk) disable iff (!rst_n)
        unmarked == '0 || 32'(unmarked) == 32'(in_flight[k]));
  end

  // Every captured record ends once: entry ended, not stored, or discarded
  logic [NUM_STREAMS-1:0][HELD_W-1:0] held;
  logic [NUM_STREAMS-1:0]             taken;
  logic [NUM_STREAMS-1:0]             discard_end;

  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      taken[k] = take_place && (32'(beat_stream) == k);
      discard_end[k] = end_valid[k] && discard[k];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        held[k] <= held[k] + HELD_W'(taken[k]) - HELD_W'(discard_end[k])
            - HELD_W'(ins_not_stored[k]) - HELD_W'(ended[k]);
      end
    end
  end

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_held
    a_busy :
    assert property (@(posedge clk) disable iff (!rst_n) match_busy[k] == (held[k] != '0));

    a_end_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(discard_end[k]) + 32'(ins_not_stored[k]) + 32'(ended[k])
            <= 32'(held[k]) + 32'(taken[k]));
  end

  // Entries of a stream in ring order while its records are held
  // Entries in ring order. Each entry names a committed record of its stream that comes
  // after the record of the stream's previous entry. Ring indices wrap at 2N and restart at
  // a ring switch, so the order is kept as the list of commits instead of by value.
  logic        entry_hs;
  int unsigned commit_list    [MAX_STREAMS][$];
  logic        entry_in_order;

  assign entry_hs = entry_valid && entry_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NUM_STREAMS; k++) commit_list[k].delete();
      entry_in_order <= 1'b1;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (commit[k]) commit_list[k].push_back(int'(commit_idx[k]));
      end
      entry_in_order <= 1'b1;
      if (entry_hs) begin
        logic found;
        found = 1'b0;
        while (!found && commit_list[entry_stream].size() > 0) begin
          found = (commit_list[entry_stream][0] == int'(entry.ring_idx));
          void'(commit_list[entry_stream].pop_front());
        end
        entry_in_order <= found;
      end
    end
  end

  a_entry_order :
  assert property (@(posedge clk) disable iff (!rst_n) entry_in_order);

  a_entry_stable :
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid && !entry_ready |=> entry_valid
      && $stable(
      {entry_stream, entry}
  ));

  // Walks read the previous frame's region only, below its stored count
  query_t last_query;
  /* verilator lint_off UNUSEDSIGNAL */
  query_t cur_query;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (q_valid && q_ready) begin
      last_query <= q;
    end
  end

  assign cur_query = (q_valid && q_ready) ? q : last_query;

  function automatic logic own_read(input logic [ER_ADDR_W-1:0] addr);
    return 32'(addr) == 32'(cur_query.q_region) * MATCH_PTS + 32'(cur_query.q_slot);
  endfunction

  function automatic logic prev_read(input logic [ER_ADDR_W-1:0] addr);
    /* verilator lint_off UNUSEDSIGNAL */
    region_t prev;
    /* verilator lint_on UNUSEDSIGNAL */
    prev = regions[cur_query.stream][cur_query.p_region];
    return cur_query.prev_valid && (prev.state == REGION_HELD) && prev.current
        && (32'(addr) >= 32'(cur_query.p_region) * MATCH_PTS)
        && (32'(addr) < 32'(cur_query.p_region) * MATCH_PTS + 32'(prev.count));
  endfunction

  a_walk_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      er_en |-> er_stream == cur_query.stream && (own_read(
      er_addr
  ) || prev_read(
      er_addr
  )));

  a_walk_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      hr_en |-> hr_stream == cur_query.stream && cur_query.prev_valid
                && hr_addr[HR_ADDR_W-1:REGION_LSB] == cur_query.p_region);

  // Heads are read only in regions that hold a frame, so after their clear
  a_head_read_engine :
  assert property (@(posedge clk) disable iff (!rst_n)
      hr_en |-> regions[hr_stream][hr_addr[HR_ADDR_W-1:REGION_LSB]].state == REGION_HELD);

  a_head_read_insert :
  assert property (@(posedge clk) disable iff (!rst_n)
      ins_hr_en |-> regions[ins_hr_stream][ins_hr_addr[HR_ADDR_W-1:REGION_LSB]].state
                    == REGION_HELD && !(hr_en && hr_stream == ins_hr_stream));

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_clear
    a_clear_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        clr_en[k] |-> regions[k][clr_addr[k][HR_ADDR_W-1:REGION_LSB]].state == REGION_CLEAR);

    a_clear_yields :
    assert property (@(posedge clk) disable iff (!rst_n) !(clr_en[k] && ins_hw_en[k]));
  end

  // Queries start after their previous frame's done, never in halt
  a_query_halt :
  assert property (@(posedge clk) disable iff (!rst_n) q_valid && q_ready |-> !halt);

  // STATUS.IDLE shows idle of the cycle before. Once it can read 1 with halt set, idle
  // stays high and no query walks or entry waits while halt stays set.
  logic idle_q;

  always_ff @(posedge clk) idle_q <= idle;

  a_halt_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      halt && idle_q |-> idle && !walking && !entry_valid);

  a_query_prev_done :
  assert property (@(posedge clk) disable iff (!rst_n) q_valid && q_ready |-> !frame_older(
      next_done[q.stream], q.frame_num
  ));

  a_query_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_valid && q_ready |-> regions[q.stream][q.q_region].state == REGION_HELD
                             && regions[q.stream][q.q_region].frame_num == q.frame_num
                             && 32'(q.q_slot) < 32'(regions[q.stream][q.q_region].count));

  a_query_walks :
  assert property (@(posedge clk) disable iff (!rst_n) q_valid && q_ready |=> walking);

  // Pending queues
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_pend
    logic [PTR_W-1:0] fill;
    logic [PTR_W-1:0] marked;
    assign fill   = pend_wr[k] - pend_rd[k];
    assign marked = pend_mark[k] - pend_rd[k];

    a_pend_fill :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(fill) <= PEND_DEPTH);

    a_pend_marks :
    assert property (@(posedge clk) disable iff (!rst_n) marked <= fill);

    a_pend_pop :
    assert property (@(posedge clk) disable iff (!rst_n) pop[k] |-> marked != '0);

    a_pend_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(fill - marked) < PEND_DEPTH);
  end

  // Query orders
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_order
    a_order_fill :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(order_count[k]) <= QDEPTH);

    a_order_fetch :
    assert property (@(posedge clk) disable iff (!rst_n)
        order_fetch && 32'(order_fetch_stream) == k |-> order_count[k] != '0);

    a_order_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        order_write && 32'(order_write_stream) == k |-> 32'(order_count[k]) < QDEPTH);
  end

  // A frame done is taken only once every committed record of its frame has been inserted
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_done_take
    logic frame_queued;
    always_comb begin
      frame_queued = 1'b0;
      for (int p = 0; p < PEND_DEPTH; p++) begin
        if (queued[k][p] && queued_frame[k][p] == next_done[k]) frame_queued = 1'b1;
      end
      for (int i = 0; i < 2; i++) begin
        if (flight_valid[i] && 32'(flight_stream[i]) == k && flight_frame[i] == next_done[k]) begin
          frame_queued = 1'b1;
        end
      end
    end

    a_done_after_inserts :
    assert property (@(posedge clk) disable iff (!rst_n) done_take[k] |-> !frame_queued);
  end

  // Frame dones waiting per tag, or taken ahead of the ledger
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_tags
    for (genvar t = 0; t < 4; t++) begin : g_tag
      a_pending_done_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          pending_done[k][t] != {1'b1, {(DONE_PENDING_W - 1) {1'b0}}}
          && pending_done[k][t] != {1'b0, {(DONE_PENDING_W - 1) {1'b1}}});
    end
  end

  // Frame dones taken ahead of the ledger. They rely on the load contract: no record of a
  // stream commits after a record of a frame two or more later, so a commit never carries a
  // frame whose done has been taken. We look back 16 frames only, because after a long
  // stall a stream's dones can lag its commits by more than half the frame numbers.
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_done_ahead
    logic [FRAME_NUM_W-1:0] behind;
    logic                   taken_before;
    logic                   taken_now;
    assign behind = next_done[k] - commit_frame[k];
    assign taken_before = (behind != '0) && (behind <= FRAME_NUM_W'(DONE_LOOK_BACK));
    assign taken_now = done_take[k] && (commit_frame[k] == next_done[k]);

    a_commit_after_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_valid[k] |-> !taken_before && !taken_now);
  end

  // The ledger reports every frame once and the frames of one tag in order, so we know the
  // frame of each ledger done. The count of a tag must equal its ledger dones not yet taken
  // less its dones taken ahead of the ledger, so that each done taken ahead is later matched
  // by the ledger done of its own frame and by no other. Frames are counted here without
  // wrap, because the dones taken can lag the ledger's by more than half the frame numbers.
  int unsigned ledger_next[NUM_STREAMS] [4];
  int unsigned dones_taken[NUM_STREAMS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        for (int t = 0; t < 4; t++) ledger_next[k][t] <= t;
        dones_taken[k] <= 0;
      end
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (done_evt[k]) begin
          ledger_next[k][done_tag[k]] <= ledger_next[k][done_tag[k]] + 4;
        end
        if (done_take[k]) begin
          dones_taken[k] <= dones_taken[k] + 1;
        end
      end
    end
  end

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_ledger
    for (genvar t = 0; t < 4; t++) begin : g_tag
      int unsigned                      first_open;
      int                               lead;
      logic        [DONE_PENDING_W-1:0] count;
      assign first_open = dones_taken[k] + ((t - dones_taken[k]) & 3);
      assign lead = int'(ledger_next[k][t] - first_open);
      assign count = DONE_PENDING_W'(lead >>> 2);

      a_pending_done_count :
      assert property (@(posedge clk) disable iff (!rst_n) pending_done[k][t] == count);
    end

    a_done_frame :
    assert property (@(posedge clk) disable iff (!rst_n)
        next_done[k] == FRAME_NUM_W'(dones_taken[k]));
  end

  a_marker_hold :
  assert property (@(posedge clk) disable iff (!rst_n) marker_valid && !marker_ack |=> marker_valid);

endmodule
