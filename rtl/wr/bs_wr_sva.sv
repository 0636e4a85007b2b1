// Checker of the record writer: AXI write manager rules, record buffer, pick and resolve,
// the release of every accepted record exactly once, match entries, the matcher tap and
// its pending places.
module bs_wr_sva
  import bs_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int NUM_ENGINES = 3,
    parameter int AXI_ADDR_W = 40,
    parameter int AXI_ID_W = 2,
    localparam int NUM_SLOTS = 1 << (ENGINE_W + SLOT_W)
) (
    input logic clk,
    input logic rst_n,

    input logic                  awvalid,
    input logic                  awready,
    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [           7:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic                  wvalid,
    input logic                  wready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic                  wlast,
    input logic                  bvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] bid,

    // The writer's arrays are padded to every engine, and the checker uses part of them
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        [MAX_ENGINES-1:0]                rec_valid,
    input logic        [MAX_ENGINES-1:0][   BEAT_W-1:0] rec_beat,
    input logic        [MAX_ENGINES-1:0][   SLOT_W-1:0] rec_slot,
    input logic        [  NUM_SLOTS-1:0]                held,
    input logic        [  NUM_SLOTS-1:0]                complete,
    input logic        [  NUM_SLOTS-1:0]                slot_free,
    input logic                                         pick_valid,
    input logic        [   STREAM_W-1:0]                pick_stream,
    input logic        [  NUM_SLOTS-1:0]                pick_onehot,
    input logic                                         s1_no_room,
    input logic                                         halt,
    input logic        [MAX_STREAMS-1:0]                halted,
    input logic        [MAX_STREAMS-1:0][NUM_SLOTS-1:0] candidate,
    input logic        [MAX_STREAMS-1:0]                in_issue,
    input logic        [MAX_STREAMS-1:0]                b_empty,
    input logic        [            3:0]                outstanding,
    input logic        [NUM_STREAMS-1:0][  EPOCH_W-1:0] out_epoch,
    input bs_resolve_t                                  resolve,
    input bs_wr_pkg::rec_meta_t [MAX_ENGINES-1:0]       rec_meta,
    input logic        [MAX_ENGINES-1:0]                release_valid,
    input logic        [MAX_ENGINES-1:0][   SLOT_W-1:0] release_slot,
    input logic        [MAX_STREAMS-1:0][RING_IDX_W-1:0] alloc_idx,
    input logic        [MAX_STREAMS-1:0][RING_IDX_W-1:0] mtap_commit_idx,
    input logic        [MAX_STREAMS-1:0][   FTAG_W-1:0] mtap_done_tag,
    input bs_match_entry_t                              mentry_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                         idle,

    // Match entries
    input logic                                         mentry_valid,
    input logic                                         mentry_ready,
    input logic        [     STREAM_W-1:0]              mentry_stream,
    input logic        [  MAX_STREAMS-1:0]              mentry_ended,
    input logic        [  MAX_STREAMS-1:0]              mring_written,
    input logic        [  MAX_STREAMS-1:0]              mring_found,
    input logic        [  MAX_STREAMS-1:0]              mring_drop_full,
    input logic        [  MAX_STREAMS-1:0]              mring_drop_window,
    input logic        [  MAX_STREAMS-1:0]              mring_drop_bus,
    input logic                                         aw_match_entry,
    input logic                                         aw_rec_last,
    input logic        [  NUM_STREAMS-1:0]              ring_issue,
    input logic                                         rec_push_req,
    input logic                                         rec_hold,
    input logic                                         entry_req,
    input logic                                         entry_push,

    // Matcher tap and frame done
    input logic        [  MAX_STREAMS-1:0]              mtap_room,
    input logic        [  MAX_STREAMS-1:0]              mtap_issue,
    input logic                                         mtap_beat_valid,
    input logic        [     STREAM_W-1:0]              mtap_beat_stream,
    input logic        [      EPOCH_W-1:0]              mtap_beat_epoch,
    input logic        [       BEAT_W-1:0]              mtap_beat,
    input logic        [  MAX_STREAMS-1:0]              mtap_commit,
    input logic        [  MAX_STREAMS-1:0]              mtap_discard,
    input logic        [  MAX_STREAMS-1:0]              mtap_done,
    input logic        [  NUM_STREAMS-1:0]              frame_done,
    input logic        [  NUM_STREAMS-1:0][ FTAG_W-1:0] frame_done_tag
);

  localparam int MAX_BURSTS = 8;
  localparam int LEN_DEPTH = 16;

  // AW stability and attributes
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ));

  a_aw_attr :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awsize == 3'd4 && awburst == 2'b01 && awlen <= 8'(REC_BEATS - 1)
                  && awaddr[3:0] == 4'h0);

  a_aw_4kb :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> 13'(awaddr[11:0]) + ((13'(awlen) + 13'd1) << 4) <= 13'h1000);

  a_aw_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> outstanding < 4'(MAX_BURSTS));

  a_aw_id :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> 32'(awid) < NUM_STREAMS);

  // W stability
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wlast}
  ));

  a_w_strb :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == '1);

  // Quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !awvalid && !wvalid && !bready);

  // W beats per burst, in AW order, never ahead of the AW
  logic [7:0] len_fifo   [LEN_DEPTH];
  logic [4:0] len_wr;
  logic [4:0] len_rd;
  logic [7:0] beat_count;
  logic       w_hs;
  logic       aw_hs;

  assign w_hs  = wvalid && wready;
  assign aw_hs = awvalid && awready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_wr     <= '0;
      len_rd     <= '0;
      beat_count <= '0;
    end else begin
      if (aw_hs) begin
        len_fifo[len_wr[3:0]] <= awlen;
        len_wr <= len_wr + 1'b1;
      end
      if (w_hs) begin
        if (wlast) begin
          len_rd <= len_rd + 1'b1;
          beat_count <= '0;
        end else begin
          beat_count <= beat_count + 1'b1;
        end
      end
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> len_wr != len_rd);

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_hs |-> wlast == (beat_count == len_fifo[len_rd[3:0]]));

  // B only for an outstanding burst of that ID
  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid && bready |-> 32'(bid) < NUM_STREAMS && !b_empty[bid[STREAM_W-1:0]]);

  // Record beats arrive in order, into a free slot
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    logic [BEAT_W-1:0] next_beat;
    logic [SLOT_W-1:0] cur_slot;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        next_beat <= '0;
        cur_slot  <= '0;
      end else if (rec_valid[e]) begin
        next_beat <= (rec_beat[e] == BEAT_W'(REC_BEATS - 1)) ? '0 : rec_beat[e] + 1'b1;
        cur_slot  <= rec_slot[e];
      end
    end

    a_rec_stream :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[e] |-> 32'(rec_meta[e].stream) < NUM_STREAMS);

    a_rec_order :
    assert property (@(posedge clk) disable iff (!rst_n) rec_valid[e] |-> rec_beat[e] == next_beat);

    a_rec_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[e] && rec_beat[e] != '0 |-> rec_slot[e] == cur_slot);

    a_rec_free_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[e] && rec_beat[e] == '0 |-> !held[{
      2'(e), rec_slot[e]
    }]);
  end

  // Slot bookkeeping
  a_complete_held :
  assert property (@(posedge clk) disable iff (!rst_n) (complete & ~held) == '0);

  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_free & ~held) == '0);

  a_pick_one :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> $onehot(
      pick_onehot
  ) && (pick_onehot & ~complete) == '0);

  // Resolves belong to the output epoch, and no record is in the writer at a switch
  a_resolve_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      resolve.valid |-> 32'(resolve.stream) < NUM_STREAMS
                        && resolve.epoch == out_epoch[resolve.stream]);

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_stream
    logic [EPOCH_W-1:0] prev_epoch;

    always_ff @(posedge clk) begin
      prev_epoch <= out_epoch[k];
    end

    a_switch_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_epoch[k] != prev_epoch |-> !in_issue[k] && b_empty[k] && candidate[k] == '0);
  end

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> $past(
      held == '0 && outstanding == '0
  ));

  // Records accepted by slot and not yet released, and per stream not yet resolved
  localparam int GSLOT_W = ENGINE_W + SLOT_W;
  localparam int PEND_W = GSLOT_W + 1;

  logic [NUM_SLOTS-1:0]                   accepted;
  logic [NUM_STREAMS-1:0][PEND_W-1:0]     pending;
  logic [NUM_ENGINES-1:0]                 rec_end;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_end
    assign rec_end[e] = rec_valid[e] && (rec_beat[e] == BEAT_W'(REC_BEATS - 1));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= '0;
      pending  <= '0;
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (release_valid[e]) begin
          accepted[{ENGINE_W'(e), release_slot[e]}] <= 1'b0;
        end
        if (rec_end[e]) begin
          accepted[{ENGINE_W'(e), rec_slot[e]}] <= 1'b1;
        end
      end
      for (int k = 0; k < NUM_STREAMS; k++) begin
        logic [PEND_W-1:0] count;
        count = pending[k];
        for (int e = 0; e < NUM_ENGINES; e++) begin
          count = count + PEND_W'(rec_end[e] && (32'(rec_meta[e].stream) == k));
        end
        pending[k] <= count - PEND_W'(resolve.valid && (32'(resolve.stream) == k));
      end
    end
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_release
    a_release_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_valid[e] |-> accepted[{ENGINE_W'(e), release_slot[e]}])
    else $error("engine %0d slot released without an accepted record", e);

    a_accept_released :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[e] && rec_beat[e] == '0 |-> !accepted[{ENGINE_W'(e), rec_slot[e]}])
    else $error("engine %0d slot reused before its release", e);
  end

  // Responses come only for bursts whose last W beat has been accepted. The writer proof
  // takes this as an assumption on the memory, so it is checked here in every simulation.
  logic [LEN_DEPTH-1:0][AXI_ID_W-1:0] burst_id;
  logic [  NUM_STREAMS-1:0][     4:0] answerable;

  always_ff @(posedge clk) begin
    if (aw_hs) begin
      burst_id[len_wr[3:0]] <= awid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answerable <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        answerable[k] <= answerable[k]
            + 5'(w_hs && wlast && 32'(burst_id[len_rd[3:0]]) == k)
            - 5'(bvalid && bready && 32'(bid) == k);
      end
    end
  end

  a_b_after_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid |-> 32'(bid) < NUM_STREAMS && answerable[bid[STREAM_W-1:0]] != '0)
  else $error("write response for ID %0d before the last W beat of its burst", bid);

  a_resolve_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      resolve.valid |-> pending[resolve.stream] != '0)
  else $error("resolve without an accepted record");

  a_resolve_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      resolve.valid |-> resolve.reason inside {
        RSN_EMITTED, RSN_WINDOW, RSN_BUS_ERROR, RSN_RING_FULL
      })
  else $error("writer resolve with reason %0d", resolve.reason);

  a_idle_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> accepted == '0 && pending == '0)
  else $error("writer idle with a record not released or not resolved");

  // Match entries: the matcher holds an entry stable until it is taken, and every entry
  // taken ends once, with exactly one of the ring events
  a_mentry_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mentry_valid && !mentry_ready |=> mentry_valid && $stable({mentry_stream, mentry_entry}))
  else $error("match entry changed or withdrawn before it was taken");

  a_mentry_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      mentry_ready |-> mentry_valid && 32'(mentry_stream) < NUM_STREAMS);

  a_mentry_reset :
  assert property (@(posedge clk) !rst_n |-> !mentry_ready);

  localparam int OPEN_W = 5;

  logic [NUM_STREAMS-1:0][OPEN_W-1:0] entries_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entries_open <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        entries_open[k] <= entries_open[k]
            + OPEN_W'(mentry_valid && mentry_ready && 32'(mentry_stream) == k)
            - OPEN_W'(mentry_ended[k]);
      end
    end
  end

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_entry
    a_entry_end_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        mentry_ended[k] |-> entries_open[k] != '0)
    else $error("stream %0d match entry ended without an entry taken", k);

    a_entry_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        mentry_ended[k] == (mring_written[k] || mring_drop_full[k] || mring_drop_window[k]
                            || mring_drop_bus[k])
        && $onehot0({mring_written[k], mring_drop_full[k], mring_drop_window[k], mring_drop_bus[k]}));

    a_entry_found :
    assert property (@(posedge clk) disable iff (!rst_n) mring_found[k] |-> mring_written[k]);

    a_switch_no_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_epoch[k] != $past(out_epoch[k]) |-> entries_open[k] == '0)
    else $error("stream %0d output settings switched with a match entry in the writer", k);
  end

  for (genvar k = NUM_STREAMS; k < MAX_STREAMS; k++) begin : g_no_entry
    a_entry_none :
    assert property (@(posedge clk) disable iff (!rst_n)
        !mentry_ended[k] && !mring_written[k] && !mring_found[k] && !mring_drop_full[k] && !mring_drop_window[k]
        && !mring_drop_bus[k] && !mtap_commit[k] && !mtap_discard[k] && !mtap_done[k]
        && !mtap_issue[k]);
  end

  a_idle_entries :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> entries_open == '0)
  else $error("writer idle with a match entry not ended");

  // An entry burst is one beat, and nothing comes between the two bursts of a split record
  logic                split_open;
  logic [AXI_ID_W-1:0] split_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_open <= 1'b0;
      split_id   <= '0;
    end else if (aw_hs) begin
      split_open <= !aw_match_entry && !aw_rec_last;
      split_id   <= awid;
    end
  end

  // Records and entries take turns at the AW queue, so neither is refused twice in a row
  a_turn_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_req && !entry_push |=> !(entry_req && !entry_push))
  else $error("match entry refused the AW queue twice in a row");

  a_turn_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_push_req && rec_hold |=> !(rec_push_req && rec_hold))
  else $error("record refused the AW queue twice in a row");

  c_entry_waits :
  cover property (@(posedge clk) disable iff (!rst_n) entry_req && !entry_push);

  c_record_waits :
  cover property (@(posedge clk) disable iff (!rst_n) rec_push_req && rec_hold);

  a_entry_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n) aw_hs && aw_match_entry |-> awlen == '0);

  a_split_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_hs && split_open |-> !aw_match_entry && awid == split_id)
  else $error("burst between the two bursts of a split record");

  // Tap beats: 0 to 8 per record, records never interleave, and a record's beats keep its
  // stream and epoch
  logic [ BEAT_W-1:0] tap_next_beat;
  logic [STREAM_W-1:0] tap_stream;
  logic [ EPOCH_W-1:0] tap_epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_next_beat <= '0;
      tap_stream    <= '0;
      tap_epoch     <= '0;
    end else if (mtap_beat_valid) begin
      tap_next_beat <= (mtap_beat == BEAT_W'(REC_BEATS - 1)) ? '0 : mtap_beat + 1'b1;
      tap_stream    <= mtap_beat_stream;
      tap_epoch     <= mtap_beat_epoch;
    end
  end

  a_tap_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      mtap_beat_valid |-> mtap_beat == tap_next_beat
                          && (mtap_beat == '0
                              || (mtap_beat_stream == tap_stream && mtap_beat_epoch == tap_epoch)))
  else $error("tap beat %0d of stream %0d out of order", mtap_beat, mtap_beat_stream);

  // Tap ends: every record issued gets one commit or one discard, after its beat 8, in
  // the order of its stream, and a commit carries the index the record was issued with
  localparam int ISSUED_DEPTH = 16;
  localparam int ISSUED_PTR_W = 5;

  logic [NUM_STREAMS-1:0][ISSUED_DEPTH-1:0][RING_IDX_W-1:0] issued_idx;
  logic [NUM_STREAMS-1:0][ISSUED_PTR_W-1:0]               issued_wr;
  logic [NUM_STREAMS-1:0][ISSUED_PTR_W-1:0]               issued_rd;
  logic [NUM_STREAMS-1:0][ISSUED_PTR_W-1:0]               beats_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_wr <= '0;
      issued_rd <= '0;
      beats_out <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (ring_issue[k]) begin
          issued_idx[k][issued_wr[k][ISSUED_PTR_W-2:0]] <= alloc_idx[k];
          issued_wr[k] <= issued_wr[k] + 1'b1;
        end
        if (mtap_commit[k] || mtap_discard[k]) begin
          issued_rd[k] <= issued_rd[k] + 1'b1;
        end
        beats_out[k] <= beats_out[k]
            + ISSUED_PTR_W'(mtap_beat_valid && 32'(mtap_beat_stream) == k
                            && mtap_beat == BEAT_W'(REC_BEATS - 1))
            - ISSUED_PTR_W'(mtap_commit[k] || mtap_discard[k]);
      end
    end
  end

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_tap
    a_tap_end_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        mtap_commit[k] || mtap_discard[k] |-> !(mtap_commit[k] && mtap_discard[k])
                                              && issued_wr[k] != issued_rd[k]
                                              && beats_out[k] != '0)
    else $error("stream %0d tap commit or discard without a record whose beats left", k);

    a_tap_commit_idx :
    assert property (@(posedge clk) disable iff (!rst_n)
        mtap_commit[k] |-> mtap_commit_idx[k] == issued_idx[k][issued_rd[k][ISSUED_PTR_W-2:0]])
    else $error("stream %0d tap commit of index %0d out of ring order", k, mtap_commit_idx[k]);

    // The ledger raises frame done from its counts, which take a record's resolve one cycle
    // later, so a done is at least two cycles behind the resolve of its frame's last
    // record. The tap's commit is two cycles ahead of that resolve and its done one cycle
    // behind the ledger's, so the matcher sees the done at least five cycles after the
    // commit.
    logic              resolved_valid;
    logic [FTAG_W-1:0] resolved_tag;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        resolved_valid <= 1'b0;
      end else begin
        resolved_valid <= resolve.valid && 32'(resolve.stream) == k;
      end
      resolved_tag <= resolve.frame;
    end

    a_done_after_resolve :
    assert property (@(posedge clk) disable iff (!rst_n)
        frame_done[k] |-> !(resolve.valid && 32'(resolve.stream) == k
                            && resolve.frame == frame_done_tag[k])
                          && !(resolved_valid && resolved_tag == frame_done_tag[k]))
    else $error("stream %0d frame done within a cycle of its frame's resolve", k);

    a_done_tap :
    assert property (@(posedge clk) disable iff (!rst_n)
        frame_done[k] |=> mtap_done[k] && mtap_done_tag[k] == $past(frame_done_tag[k]));
  end

  // Pending places in the matcher. A pick needs one unless a halt lets the record through
  // to be dropped, and the tag then marks the record to be dropped. An issued record was
  // picked with a place, and the stream's next pick comes at least three cycles after the
  // issue pulse, by which time the matcher counts the place as reserved.
  a_pick_match_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && !mtap_room[pick_stream] |-> halt || halted[pick_stream])
  else $error("stream %0d record picked without a pending place in the matcher", pick_stream);

  a_pick_no_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && !mtap_room[pick_stream] |=> s1_no_room);

  a_issue_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(mtap_issue) && mtap_issue[NUM_STREAMS-1:0] == ring_issue);

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_place
    logic       picked_with_room;
    logic [1:0] issue_recent;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        picked_with_room <= 1'b0;
        issue_recent     <= '0;
      end else begin
        if (pick_valid && 32'(pick_stream) == k) begin
          picked_with_room <= mtap_room[k];
        end
        issue_recent <= {issue_recent[0], mtap_issue[k]};
      end
    end

    a_issue_room :
    assert property (@(posedge clk) disable iff (!rst_n) mtap_issue[k] |-> picked_with_room)
    else $error("stream %0d record issued without a pending place in the matcher", k);

    a_issue_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
        pick_valid && 32'(pick_stream) == k |-> !mtap_issue[k] && issue_recent == '0)
    else $error("stream %0d picked within three cycles of its issue pulse", k);
  end

  a_idle_tap :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> issued_wr == issued_rd && beats_out == '0)
  else $error("writer idle with a record whose tap commit or discard is due");

endmodule

bind bs_wr bs_wr_sva #(
    .NUM_STREAMS(NUM_STREAMS),
    .NUM_ENGINES(NUM_ENGINES),
    .AXI_ADDR_W (AXI_ADDR_W),
    .AXI_ID_W   (AXI_ID_W)
) u_bs_wr_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .awvalid    (awvalid),
    .awready    (awready),
    .awid       (awid),
    .awaddr     (awaddr),
    .awlen      (awlen),
    .awsize     (awsize),
    .awburst    (awburst),
    .wvalid     (wvalid),
    .wready     (wready),
    .wdata      (wdata),
    .wstrb      (wstrb),
    .wlast      (wlast),
    .bvalid     (bvalid),
    .bready     (bready),
    .bid        (bid),
    .rec_valid  (rec_valid),
    .rec_beat   (rec_beat),
    .rec_slot   (rec_slot),
    .held       (held),
    .complete   (complete),
    .slot_free  (slot_free),
    .pick_valid (pick_valid),
    .pick_stream(pick_stream),
    .pick_onehot(pick_onehot),
    .s1_no_room (s1_tag.no_room),
    .halt       (halt),
    .halted     (halted),
    .candidate  (candidate),
    .in_issue   (in_issue),
    .b_empty    (b_empty),
    .outstanding(outstanding),
    .out_epoch  (out_epoch),
    .resolve    (resolve),
    .rec_meta   (rec_meta),
    .release_valid(credit.release_valid),
    .release_slot(credit.release_slot),
    .alloc_idx  (alloc_idx),
    .mtap_commit_idx(tap.commit_idx),
    .mtap_done_tag(tap.done_tag),
    .mentry_entry(mentry.entry),
    .idle       (idle),
    .mentry_valid(mentry.valid),
    .mentry_ready(mentry.ready),
    .mentry_stream(mentry.stream),
    .mentry_ended(mentry.ended),
    .mring_written(mring.written),
    .mring_found(mring.found),
    .mring_drop_full(mring.drop_full),
    .mring_drop_window(mring.drop_window),
    .mring_drop_bus(mring.drop_bus),
    .aw_match_entry(aw_head.match_entry),
    .aw_rec_last(aw_rec_last),
    .ring_issue (ring_issue[NUM_STREAMS-1:0]),
    .rec_push_req(rec_push_req),
    .rec_hold   (rec_hold),
    .entry_req  (entry_req),
    .entry_push (entry_push),
    .mtap_room  (tap.room),
    .mtap_issue (tap.issue),
    .mtap_beat_valid(tap.beat_valid),
    .mtap_beat_stream(tap.beat_stream),
    .mtap_beat_epoch(tap.beat_epoch),
    .mtap_beat  (tap.beat),
    .mtap_commit(tap.commit),
    .mtap_discard(tap.discard),
    .mtap_done  (tap.done),
    .frame_done (frame_done),
    .frame_done_tag(frame_done_tag)
);
