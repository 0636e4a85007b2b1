// Formal harness of the record writer at two streams, with the record data left out
module fv_wr
  import bs_pkg::*;
  import bs_wr_pkg::*;
#(
    parameter int NE = 1
) (
    input logic clk,

    // Engines
    input logic [NE-1:0]               rec_valid_in,
    input logic [NE-1:0][  SLOT_W-1:0] rec_slot_in,
    input logic [NE-1:0][STREAM_W-1:0] rec_stream_in,
    input logic [NE-1:0][  FTAG_W-1:0] rec_frame_in,
    input logic [NE-1:0][ EPOCH_W-1:0] rec_epoch_in,
    input logic                        watch,

    // Scheduler, registers and software
    input bs_cfg_t [1:0][           1:0] cfg_in,
    input logic    [1:0][   EPOCH_W-1:0] out_epoch_in,
    input logic                          halt,
    input logic    [1:0]                 cons_wr,
    input logic    [1:0][RING_IDX_W-1:0] cons_wr_idx,
    input logic    [1:0][   EPOCH_W-1:0] cons_wr_epoch,

    // Matcher
    input logic [1:0] match_room,

    // Memory
    input logic       awready,
    input logic       wready,
    input logic       bvalid,
    input logic [1:0] bid,
    input logic [1:0] bresp,

    input logic rst_n_in
);

  localparam int NS = 2;
  localparam int NG = NE * CREDITS_PER_ENGINE;
  localparam int COUNT_W = 5;
  localparam int AW_DEPTH = 4;
  localparam int CMD_DEPTH = 8;
  localparam int OUT_DEPTH = 4;
  localparam int TAG_STAGES = 2;
  localparam int RESOLVE_STAGES = 3;
  localparam int BURST_PTR_W = 4;
  localparam logic [FTAG_W-1:0] MARK = '1;

  // Reset in the first cycle, and with FV_RESET in any cycle after it
  logic init = 1'b1;
  logic rst_n;
  always_ff @(posedge clk) init <= 1'b0;
`ifdef FV_RESET
  assign rst_n = !init && rst_n_in;
`else
  assign rst_n = !init;
`endif

  bs_rec_if rec_if[NE] ();
  bs_credit_if credit_if ();

  // Match entries, their ring and frame done are tied off, so the proof covers the record
  // path as it was before matching. The matcher's pending places come and go freely.
  bs_mtap_if mtap_if ();
  bs_mentry_if mentry_if ();
  bs_mring_if mring_if ();

  assign mtap_if.room = MAX_STREAMS'(match_room);

  assign mentry_if.valid = 1'b0;
  assign mentry_if.stream = '0;
  assign mentry_if.entry = '0;
  assign mring_if.cons_wr = '0;
  assign mring_if.cons_wr_idx = '0;
  assign mring_if.cons_wr_epoch = '0;

  logic        [        NS-1:0][RING_IDX_W-1:0] prod_idx;
  logic        [        NS-1:0][RING_IDX_W-1:0] cons_idx;
  logic        [        NS-1:0][   EPOCH_W-1:0] ring_epoch;
  bs_resolve_t                                  resolve;
  logic        [        NS-1:0]                 ring_full_evt;
  logic        [        NS-1:0]                 ring_thresh;
  logic        [        NS-1:0]                 out_error;
  logic                                         idle;
  logic                                         awvalid;
  logic        [           1:0]                 awid;
  logic        [          39:0]                 awaddr;
  logic        [           7:0]                 awlen;
  logic        [           2:0]                 awsize;
  logic        [           1:0]                 awburst;
  logic                                         awlock;
  logic        [           3:0]                 awcache;
  logic        [           2:0]                 awprot;
  logic        [           3:0]                 awqos;
  logic                                         wvalid;
  logic        [AXI_DATA_W-1:0]                 wdata;
  logic        [AXI_STRB_W-1:0]                 wstrb;
  logic                                         wlast;
  logic                                         bready;

  // Beat numbers are counted here, so the engines send them in order
  logic        [        NE-1:0][    BEAT_W-1:0] next_beat;
  logic        [        NE-1:0][    SLOT_W-1:0] cur_slot;

  for (genvar e = 0; e < NE; e++) begin : g_engine
    assign rec_if[e].valid  = rec_valid_in[e];
    assign rec_if[e].beat   = next_beat[e];
    assign rec_if[e].data   = '0;
    assign rec_if[e].stream = rec_stream_in[e];
    assign rec_if[e].frame  = rec_frame_in[e];
    assign rec_if[e].epoch  = rec_epoch_in[e];
    assign rec_if[e].slot   = rec_slot_in[e];
  end

  bs_wr #(
      .NUM_STREAMS(NS),
      .NUM_ENGINES(NE),
      .AXI_ADDR_W (40),
      .AXI_ID_W   (2)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg_in),
      .out_epoch    (out_epoch_in),
      .halt         (halt),
      .idle         (idle),
      .rec          (rec_if),
      .credit       (credit_if),
      .cons_wr      (cons_wr),
      .cons_wr_idx  (cons_wr_idx),
      .cons_wr_epoch(cons_wr_epoch),
      .prod_idx     (prod_idx),
      .cons_idx     (cons_idx),
      .ring_epoch   (ring_epoch),
      .resolve      (resolve),
      .ring_full_evt(ring_full_evt),
      .ring_thresh  (ring_thresh),
      .out_error    (out_error),
      .frame_done   ('0),
      .frame_done_tag('0),
      .tap          (mtap_if),
      .mentry       (mentry_if),
      .mring        (mring_if),
      .awvalid      (awvalid),
      .awready      (awready),
      .awid         (awid),
      .awaddr       (awaddr),
      .awlen        (awlen),
      .awsize       (awsize),
      .awburst      (awburst),
      .awlock       (awlock),
      .awcache      (awcache),
      .awprot       (awprot),
      .awqos        (awqos),
      .wvalid       (wvalid),
      .wready       (wready),
      .wdata        (wdata),
      .wstrb        (wstrb),
      .wlast        (wlast),
      .bvalid       (bvalid),
      .bready       (bready),
      .bid          (bid),
      .bresp        (bresp)
  );

  // Records accepted and not yet released, per slot
  logic [NE-1:0]             rec_end;
  logic [NE-1:0]             receiving;
  logic [NE-1:0]             release_valid;
  logic [NE-1:0][SLOT_W-1:0] release_slot;
  logic [NG-1:0]             accepted;

  for (genvar e = 0; e < NE; e++) begin : g_track
    assign rec_end[e] = rec_valid_in[e] && (next_beat[e] == BEAT_W'(REC_BEATS - 1));
    assign receiving[e] = (next_beat[e] != '0);
    assign release_valid[e] = credit_if.release_valid[e];
    assign release_slot[e] = credit_if.release_slot[e];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        next_beat[e] <= '0;
      end else if (rec_valid_in[e]) begin
        next_beat[e] <= rec_end[e] ? '0 : next_beat[e] + 1'b1;
        cur_slot[e]  <= rec_slot_in[e];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= '0;
    end else begin
      for (int e = 0; e < NE; e++) begin
        if (release_valid[e]) accepted[e*CREDITS_PER_ENGINE+int'(release_slot[e])] <= 1'b0;
        if (rec_end[e]) accepted[e*CREDITS_PER_ENGINE+int'(rec_slot_in[e])] <= 1'b1;
      end
    end
  end

  // The watched record: one record, picked freely, is the only one ever to carry frame
  // tag MARK. The writer only carries the frame tag, so its resolves can be told apart by
  // it without counting.
  logic                armed;
  logic                resolved;
  logic [STREAM_W-1:0] w_stream;
  logic                w_resolve;
  logic                w_held;
  logic [      NE-1:0] w_pick;

  // Of records that end together, the lowest engine's may be the watched one
  always_comb begin
    for (int e = 0; e < NE; e++) begin
      w_pick[e] = rec_end[e] && watch && !armed;
      for (int j = 0; j < e; j++) begin
        if (rec_end[j]) w_pick[e] = 1'b0;
      end
    end
  end

  assign w_resolve = resolve.valid && (resolve.frame == MARK);
  assign w_held = armed && !resolved;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed    <= 1'b0;
      resolved <= 1'b0;
    end else begin
      for (int e = 0; e < NE; e++) begin
        if (w_pick[e]) begin
          armed    <= 1'b1;
          w_stream <= rec_stream_in[e];
        end
      end
      if (w_resolve) resolved <= 1'b1;
    end
  end

  // Bursts in AW order from their AW to their last W beat, and per stream the bursts whose
  // W beats are all out and whose response is still due
  logic                                 aw_hs;
  logic                                 w_done;
  logic                                 b_hs;
  logic [  CMD_DEPTH-1:0][STREAM_W-1:0] burst_stream;
  logic [BURST_PTR_W-1:0]               burst_wr;
  logic [BURST_PTR_W-1:0]               burst_rd;
  logic [         NS-1:0][ COUNT_W-1:0] answerable;

  assign aw_hs  = awvalid && awready;
  assign w_done = wvalid && wready && wlast;
  assign b_hs   = bvalid && bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_wr   <= '0;
      burst_rd   <= '0;
      answerable <= '0;
    end else begin
      if (aw_hs) begin
        burst_stream[burst_wr[BURST_PTR_W-2:0]] <= STREAM_W'(awid);
        burst_wr <= burst_wr + 1'b1;
      end
      if (w_done) burst_rd <= burst_rd + 1'b1;
      for (int k = 0; k < NS; k++) begin
        answerable[k] <= answerable[k]
            + COUNT_W'(w_done && burst_stream[burst_rd[BURST_PTR_W-2:0]] == STREAM_W'(k))
            - COUNT_W'(b_hs && bid == 2'(k));
      end
    end
  end

  // Guarantees of the neighbours. An engine sends a record's beats in order into one slot
  // of its own, and starts a record only in a slot released since its last record there.
  // The memory answers a burst only after its last W beat. Everything else is free in
  // every cycle: the record data and epoch, the output epochs, the configuration in both
  // banks, halt and the consumer writes.
  //
  // We also assume that the engines, the scheduler's credits and the interconnect share
  // the writer's reset. A record cut by a reset is never resumed, every slot is free after
  // it, and no burst issued before it is answered. The model states this by clearing its
  // beat counts, slots and bursts with the unit. Beats and responses in a reset cycle are
  // free, but carry no MARK, so the watched record is picked out of reset.
  always_comb begin
    if (init) begin
      assume (rec_valid_in == '0 && !bvalid);
    end else if (!rst_n) begin
      for (int e = 0; e < NE; e++) begin
        if (rec_valid_in[e]) assume (rec_frame_in[e] != MARK);
      end
    end else begin
      for (int e = 0; e < NE; e++) begin
        if (rec_valid_in[e]) begin
          assume (rec_stream_in[e] < STREAM_W'(NS));
          if (receiving[e]) begin
            assume (rec_slot_in[e] == cur_slot[e]);
          end else begin
            assume (!accepted[e*CREDITS_PER_ENGINE+int'(rec_slot_in[e])]);
          end
        end
        if (rec_end[e]) begin
          assume ((rec_frame_in[e] == MARK) == w_pick[e]);
        end
      end
      if (bvalid) begin
        assume (bid < 2'(NS) && answerable[bid[0]] != '0);
      end
    end
  end

  // Reset: no AXI handshake while rst_n is low, and no release or resolve from the second
  // reset cycle on
  logic reset_before;

  always_ff @(posedge clk) reset_before <= !rst_n;

  always_comb begin
    if (!init && !rst_n) begin
      assert (!awvalid && !wvalid && !bready);
      if (reset_before) begin
        assert (release_valid == '0 && !resolve.valid);
      end
    end
  end

  // Exactly once. A slot is released only while it holds an accepted record. The watched
  // record is resolved once, after its acceptance, for its own stream and with a writer's
  // reason. An idle writer holds no record.
  always_comb begin
    if (rst_n) begin
      for (int e = 0; e < NE; e++) begin
        if (release_valid[e]) begin
          assert (accepted[e*CREDITS_PER_ENGINE+int'(release_slot[e])]);
        end
      end
      if (w_resolve) begin
        assert (armed && !resolved && resolve.stream == w_stream);
      end
      if (resolve.valid) begin
        assert (resolve.stream < STREAM_W'(NS));
        assert (resolve.reason == RSN_EMITTED || resolve.reason == RSN_WINDOW ||
                resolve.reason == RSN_BUS_ERROR || resolve.reason == RSN_RING_FULL);
      end
      if (idle) begin
        assert (accepted == '0 && !w_held);
      end
      if (w_done) begin
        assert (burst_wr != burst_rd);
      end
    end
  end

  // Pending places in the matcher. A record is picked only with a place, unless a halt
  // lets it through, and is then marked to be dropped. The stream's next pick comes at
  // least three cycles after its issue pulse.
  logic [NS-1:0] issue_age1;
  logic [NS-1:0] issue_age2;
  logic          picked_no_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_age1     <= '0;
      issue_age2     <= '0;
      picked_no_room <= 1'b0;
    end else begin
      issue_age1     <= mtap_if.issue[NS-1:0];
      issue_age2     <= issue_age1;
      picked_no_room <= u_wr.pick_valid && !match_room[u_wr.pick_stream[0]];
    end
  end

  always_comb begin
    if (rst_n) begin
      if (u_wr.pick_valid) begin
        assert (u_wr.pick_stream < STREAM_W'(NS));
        assert (match_room[u_wr.pick_stream[0]] || halt || u_wr.halted[u_wr.pick_stream]);
        assert (!mtap_if.issue[u_wr.pick_stream] && !issue_age1[u_wr.pick_stream[0]] &&
                !issue_age2[u_wr.pick_stream[0]]);
      end
      if (picked_no_room) begin
        assert (u_wr.s1_valid && u_wr.s1_tag.no_room);
      end
      assert (mtap_if.issue[MAX_STREAMS-1:NS] == '0);
    end
  end

  // Invariants for the induction

  // Entries of the writer's queues, with a live flag each. The W channel's entry types
  // are local to bs_wr_wch: a burst is {match_entry, stream, epoch, engine, slot, first,
  // beats, rec_last}, and the tag of a beat, below its data, is {match_entry, stream,
  // epoch, beat, engine, slot, last, rec_last}.
  localparam int CMD_SLOT_LSB = 2 * BEAT_W + 1;
  localparam int CMD_ENTRY_BIT = CMD_SLOT_LSB + GSLOT_W + EPOCH_W + STREAM_W;
  localparam int BEAT_SLOT_LSB = 2;
  localparam int BEAT_ENTRY_BIT = BEAT_SLOT_LSB + GSLOT_W + BEAT_W + EPOCH_W + STREAM_W;

  function automatic logic live(input logic [3:0] index, input logic [3:0] rd_ptr,
                                input logic [4:0] count, input logic [3:0] mask);
    return 5'((index - rd_ptr) & mask) < count;
  endfunction

  function automatic logic [GSLOT_W-1:0] tag_slot(input rec_tag_t tag);
    return {tag.engine, tag.slot};
  endfunction

  logic      [        NG-1:0]                 held;
  logic      [        NG-1:0]                 complete;
  logic      [        NG-1:0]                 loading;
  logic      [        NG-1:0]                 releasing;
  logic      [           4:0]                 stage_valid;
  rec_tag_t  [           4:0]                 stage_tag;
  aw_entry_t [  AW_DEPTH-1:0]                 aw_entry;
  logic      [  AW_DEPTH-1:0]                 aw_live;
  logic      [ CMD_DEPTH-1:0]                 cmd_live;
  logic      [ CMD_DEPTH-1:0]                 cmd_rec_last;
  logic      [ CMD_DEPTH-1:0][   GSLOT_W-1:0] cmd_slot;
  logic      [ OUT_DEPTH-1:0]                 out_live;
  logic      [ OUT_DEPTH-1:0]                 out_last;
  logic      [ OUT_DEPTH-1:0]                 out_rec_last;
  logic      [ OUT_DEPTH-1:0][   GSLOT_W-1:0] out_slot;
  logic      [TAG_STAGES-1:0]                 tag_last;
  logic      [TAG_STAGES-1:0][   GSLOT_W-1:0] tag_slot_q;
  logic      [        NS-1:0][MAX_BURSTS-1:0] b_live;
  b_entry_t  [        NS-1:0][MAX_BURSTS-1:0] b_entry;
  logic      [        NS-1:0][           3:0] b_count;

  assign held = u_wr.held[NG-1:0];
  assign complete = u_wr.complete[NG-1:0];
  assign stage_valid = {u_wr.s5_valid, u_wr.s4_valid, u_wr.s3_valid, u_wr.s2_valid, u_wr.s1_valid};
  assign stage_tag = {u_wr.s5_tag, u_wr.s4_tag, u_wr.s3_tag, u_wr.s2_tag, u_wr.s1_tag};

  for (genvar i = 0; i < AW_DEPTH; i++) begin : g_aw
    assign aw_entry[i] = u_wr.u_aw_fifo.entries[i];
    assign aw_live[i] = live(
        4'(i), 4'(u_wr.u_aw_fifo.rd_ptr), 5'(u_wr.u_aw_fifo.count), 4'(AW_DEPTH - 1)
    );
  end

  for (genvar i = 0; i < CMD_DEPTH; i++) begin : g_cmd
    assign cmd_live[i] = live(
        4'(i), 4'(u_wr.u_wch.u_cmd_fifo.rd_ptr), 5'(u_wr.u_wch.u_cmd_fifo.count), 4'(CMD_DEPTH - 1)
    );
    assign cmd_rec_last[i] = u_wr.u_wch.u_cmd_fifo.entries[i][0];
    assign cmd_slot[i] = u_wr.u_wch.u_cmd_fifo.entries[i][CMD_SLOT_LSB+:GSLOT_W];
  end

  for (genvar i = 0; i < OUT_DEPTH; i++) begin : g_out
    assign out_live[i] = live(
        4'(i), 4'(u_wr.u_wch.u_out_fifo.rd_ptr), 5'(u_wr.u_wch.u_out_fifo.count), 4'(OUT_DEPTH - 1)
    );
    assign out_rec_last[i] = u_wr.u_wch.u_out_fifo.entries[i][0];
    assign out_last[i] = u_wr.u_wch.u_out_fifo.entries[i][1];
    assign out_slot[i] = u_wr.u_wch.u_out_fifo.entries[i][BEAT_SLOT_LSB+:GSLOT_W];
  end

  for (genvar i = 0; i < TAG_STAGES; i++) begin : g_tag
    assign tag_last[i]   = u_wr.u_wch.tag_valid[i] && u_wr.u_wch.tag_pipe[i].last;
    assign tag_slot_q[i] = {u_wr.u_wch.tag_pipe[i].engine, u_wr.u_wch.tag_pipe[i].slot};
  end

  for (genvar k = 0; k < NS; k++) begin : g_b
    assign b_count[k] = u_wr.u_resp.g_bq[k].u_b_fifo.count;
    for (genvar i = 0; i < MAX_BURSTS; i++) begin : g_entry
      assign b_entry[k][i] = u_wr.u_resp.g_bq[k].u_b_fifo.entries[i];
      assign b_live[k][i] = live(
          4'(i), 4'(u_wr.u_resp.g_bq[k].u_b_fifo.rd_ptr), 5'(b_count[k]), 4'(MAX_BURSTS - 1)
      );
    end
  end

  // Places of one record: its complete flag, an issue stage, the address queue, and in
  // the W channel the entries of its last burst. The first bursts of a split record are
  // not places, because its address queue entry stays until the last one is issued.
  localparam int PLACES = NG + 5 + AW_DEPTH + CMD_DEPTH + TAG_STAGES + OUT_DEPTH;

  function automatic logic one_hot(input logic [PLACES-1:0] bits);
    return (bits != '0) && ((bits & (bits - 1'b1)) == '0);
  endfunction

  logic [NG-1:0][PLACES-1:0] slot_at;

  always_comb begin
    for (int g = 0; g < NG; g++) begin
      int e;
      e = g / CREDITS_PER_ENGINE;
      loading[g] = receiving[e] && (int'(cur_slot[e]) == g % CREDITS_PER_ENGINE);
      releasing[g] = release_valid[e] && (int'(release_slot[e]) == g % CREDITS_PER_ENGINE);
      slot_at[g] = '0;
      slot_at[g][g] = complete[g];
      for (int i = 0; i < 5; i++) begin
        slot_at[g][NG+i] = stage_valid[i] && tag_slot(stage_tag[i]) == GSLOT_W'(g);
      end
      for (int i = 0; i < AW_DEPTH; i++) begin
        slot_at[g][NG+5+i] = aw_live[i] && tag_slot(aw_entry[i].tag) == GSLOT_W'(g);
      end
      for (int i = 0; i < CMD_DEPTH; i++) begin
        slot_at[g][NG+5+AW_DEPTH+i] = cmd_live[i] && cmd_rec_last[i] && cmd_slot[i] == GSLOT_W'(g);
      end
      for (int i = 0; i < TAG_STAGES; i++) begin
        slot_at[g][NG+5+AW_DEPTH+CMD_DEPTH+i] = tag_last[i] && u_wr.u_wch.tag_pipe[i].rec_last &&
            tag_slot_q[i] == GSLOT_W'(g);
      end
      for (int i = 0; i < OUT_DEPTH; i++) begin
        slot_at[g][NG+5+AW_DEPTH+CMD_DEPTH+TAG_STAGES+i] = out_live[i] && out_last[i] &&
            out_rec_last[i] && out_slot[i] == GSLOT_W'(g);
      end
    end
  end

  // Places of the watched record up to its resolve: its complete slot, an issue stage, the
  // address queue, its last burst in the response queue of its stream, and the resolve
  // pipeline
  localparam int W_PLACES = NG + 5 + AW_DEPTH + NS * MAX_BURSTS + RESOLVE_STAGES;

  logic [W_PLACES-1:0] w_at;
  logic                w_place;

  always_comb begin
    w_at = '0;
    for (int g = 0; g < NG; g++) begin
      w_at[g] = complete[g] && u_wr.slot_meta[g].frame == MARK;
    end
    for (int i = 0; i < 5; i++) begin
      w_at[NG+i] = stage_valid[i] && stage_tag[i].frame == MARK;
    end
    for (int i = 0; i < AW_DEPTH; i++) begin
      w_at[NG+5+i] = aw_live[i] && aw_entry[i].tag.frame == MARK;
    end
    for (int k = 0; k < NS; k++) begin
      for (int i = 0; i < MAX_BURSTS; i++) begin
        w_at[NG+5+AW_DEPTH+k*MAX_BURSTS+i] = b_live[k][i] && b_entry[k][i].rec_last &&
            b_entry[k][i].frame == MARK;
      end
    end
    for (int i = 0; i < RESOLVE_STAGES; i++) begin
      w_at[NG+5+AW_DEPTH+NS*MAX_BURSTS+i] = u_wr.u_resp.resolve_pipe[i].valid &&
          u_wr.u_resp.resolve_pipe[i].frame == MARK;
    end
    w_place = (w_at != '0) && ((w_at & (w_at - 1'b1)) == '0);
  end

  // Bursts whose W beats are not all out, per stream and in all
  logic [         NS-1:0][BURST_PTR_W-1:0] w_due;
  logic [BURST_PTR_W-1:0]                  w_bursts;

  always_comb begin
    w_due = '0;
    for (int i = 0; i < CMD_DEPTH; i++) begin
      logic [BURST_PTR_W-2:0] offset;
      offset = (BURST_PTR_W - 1)'(i) - burst_rd[BURST_PTR_W-2:0];
      if (BURST_PTR_W'(offset) < burst_wr - burst_rd) begin
        w_due[burst_stream[i]] = w_due[burst_stream[i]] + 1'b1;
      end
    end
    w_bursts = BURST_PTR_W'(u_wr.u_wch.u_cmd_fifo.count);
    for (int i = 0; i < TAG_STAGES; i++) begin
      w_bursts = w_bursts + BURST_PTR_W'(tag_last[i]);
    end
    for (int i = 0; i < OUT_DEPTH; i++) begin
      w_bursts = w_bursts + BURST_PTR_W'(out_live[i] && out_last[i]);
    end
  end

  always_comb begin
    if (rst_n) begin
      // Queue pointers
      assert (u_wr.u_aw_fifo.count <= 3'(AW_DEPTH));
      assert (u_wr.u_aw_fifo.wr_ptr == u_wr.u_aw_fifo.rd_ptr + 2'(u_wr.u_aw_fifo.count));
      assert (u_wr.u_wch.u_cmd_fifo.count <= 4'(CMD_DEPTH));
      assert (u_wr.u_wch.u_cmd_fifo.wr_ptr ==
              u_wr.u_wch.u_cmd_fifo.rd_ptr + 3'(u_wr.u_wch.u_cmd_fifo.count));
      assert (u_wr.u_wch.u_out_fifo.wr_ptr ==
              u_wr.u_wch.u_out_fifo.rd_ptr + 2'(u_wr.u_wch.u_out_fifo.count));
      assert (4'(u_wr.u_wch.u_out_fifo.count) + 4'(u_wr.u_wch.in_flight) <= 4'(OUT_DEPTH));
      for (int k = 0; k < NS; k++) begin
        assert (b_count[k] <= 4'(MAX_BURSTS));
      end
      assert (u_wr.u_resp.g_bq[0].u_b_fifo.wr_ptr ==
              u_wr.u_resp.g_bq[0].u_b_fifo.rd_ptr + 3'(b_count[0]));
      assert (u_wr.u_resp.g_bq[1].u_b_fifo.wr_ptr ==
              u_wr.u_resp.g_bq[1].u_b_fifo.rd_ptr + 3'(b_count[1]));

      // Bursts issued and unanswered, with W beats due, and answerable
      assert (5'(u_wr.outstanding) == 5'(b_count[0]) + 5'(b_count[1]));
      assert (u_wr.outstanding <= 4'(MAX_BURSTS));
      assert (burst_wr - burst_rd == w_bursts);
      assert (burst_wr - burst_rd <= BURST_PTR_W'(CMD_DEPTH));
      assert (BURST_PTR_W'(w_due[0] + w_due[1]) == burst_wr - burst_rd);
      for (int k = 0; k < NS; k++) begin
        assert (answerable[k] <= COUNT_W'(MAX_BURSTS));
        assert (5'(b_count[k]) == answerable[k] + 5'(w_due[k]));
      end

      // With no match entry offered, the entry path and every queue hold none
      assert (!u_wr.u_entry.e1_valid && !u_wr.u_entry.e2_valid && !u_wr.u_entry.e3_valid &&
              !u_wr.u_entry.e4_valid);
      assert (u_wr.u_entry.open == '0 && u_wr.u_entry.ended == '0);
      assert (u_wr.u_wch.u_entry_fifo.count == '0);
      for (int i = 0; i < AW_DEPTH; i++) begin
        if (aw_live[i]) assert (!aw_entry[i].match_entry);
      end
      for (int i = 0; i < CMD_DEPTH; i++) begin
        if (cmd_live[i]) assert (!u_wr.u_wch.u_cmd_fifo.entries[i][CMD_ENTRY_BIT]);
      end
      for (int i = 0; i < TAG_STAGES; i++) begin
        if (u_wr.u_wch.tag_valid[i]) assert (!u_wr.u_wch.tag_pipe[i].match_entry);
      end
      for (int i = 0; i < OUT_DEPTH; i++) begin
        if (out_live[i]) assert (!u_wr.u_wch.u_out_fifo.entries[i][BEAT_ENTRY_BIT]);
      end
      for (int k = 0; k < NS; k++) begin
        for (int i = 0; i < MAX_BURSTS; i++) begin
          if (b_live[k][i]) assert (!b_entry[k][i].match_entry);
        end
      end

      // Slots: each holds its record in exactly one place from its last beat to its
      // release
      assert (u_wr.held[NUM_SLOTS-1:NG] == '0 && u_wr.complete[NUM_SLOTS-1:NG] == '0);
      for (int g = 0; g < NG; g++) begin
        assert (!loading[g] || (held[g] && !accepted[g]));
        assert (!(held[g] && releasing[g]));
        assert (accepted[g] == ((held[g] && !loading[g]) || releasing[g]));
        if (held[g] && !loading[g]) begin
          assert (one_hot(slot_at[g]));
        end else begin
          assert (slot_at[g] == '0);
        end
      end

      // Complete records are in a strict order of age
      for (int g = 0; g < NG; g++) begin
        if (complete[g]) begin
          assert (u_wr.slot_meta[g].stream < STREAM_W'(NS));
          assert (!u_wr.older[g][g]);
          for (int j = 0; j < NG; j++) begin
            if (j != g && complete[j]) begin
              assert (u_wr.older[g][j] != u_wr.older[j][g]);
              for (int l = 0; l < NG; l++) begin
                if (complete[l] && u_wr.older[g][j] && u_wr.older[j][l]) begin
                  assert (u_wr.older[g][l]);
                end
              end
            end
          end
        end
      end

      // The watched record is in exactly one place until its resolve, of its stream
      assert (armed || !resolved);
      if (w_held) begin
        assert (w_place);
      end else begin
        assert (w_at == '0);
      end
      for (int g = 0; g < NG; g++) begin
        if (w_at[g]) assert (u_wr.slot_meta[g].stream == w_stream);
      end
      for (int i = 0; i < 5; i++) begin
        if (w_at[NG+i]) assert (stage_tag[i].stream == w_stream);
      end
      for (int i = 0; i < AW_DEPTH; i++) begin
        if (w_at[NG+5+i]) assert (aw_entry[i].tag.stream == w_stream);
      end
      for (int k = 0; k < NS; k++) begin
        for (int i = 0; i < MAX_BURSTS; i++) begin
          if (w_at[NG+5+AW_DEPTH+k*MAX_BURSTS+i]) assert (w_stream == STREAM_W'(k));
        end
      end
      for (int i = 0; i < RESOLVE_STAGES; i++) begin
        if (w_at[NG+5+AW_DEPTH+NS*MAX_BURSTS+i]) begin
          assert (u_wr.u_resp.resolve_pipe[i].stream == w_stream);
        end
      end

      // An idle writer was empty in the cycle before, so only a record's first beat can
      // have arrived since
      if (idle) begin
        assert ((held & ~loading) == '0 && complete == '0 && releasing == '0);
        assert (stage_valid == '0);
        assert (u_wr.u_aw_fifo.count == '0 && u_wr.outstanding == '0);
        assert (u_wr.u_wch.u_cmd_fifo.count == '0 && u_wr.u_wch.tag_valid == '0 &&
                u_wr.u_wch.u_out_fifo.count == '0);
        for (int i = 0; i < RESOLVE_STAGES; i++) begin
          assert (!u_wr.u_resp.resolve_pipe[i].valid);
        end
      end

      for (int e = 0; e < NE; e++) begin
        assert (next_beat[e] < BEAT_W'(REC_BEATS));
      end

      // Engines, streams and reasons of the records inside
      for (int i = 0; i < 5; i++) begin
        if (stage_valid[i]) begin
          assert (stage_tag[i].engine < ENGINE_W'(NE));
          assert (stage_tag[i].stream < STREAM_W'(NS));
        end
      end

      // One record per stream in the issue path, and the settle count after an issue
      for (int i = 0; i < 5; i++) begin
        if (stage_valid[i]) begin
          assert (u_wr.in_issue[stage_tag[i].stream]);
          for (int j = 0; j < i; j++) begin
            if (stage_valid[j]) assert (stage_tag[j].stream != stage_tag[i].stream);
          end
        end
      end
      for (int k = 0; k < NS; k++) begin
        if (issue_age1[k]) assert (u_wr.u_arb.settle[k] == 2'd2 && !u_wr.in_issue[k]);
        if (issue_age2[k]) assert (u_wr.u_arb.settle[k] == 2'd1 && !u_wr.in_issue[k]);
      end
      for (int i = 0; i < AW_DEPTH; i++) begin
        if (aw_live[i]) begin
          assert (aw_entry[i].tag.engine < ENGINE_W'(NE));
          assert (aw_entry[i].tag.stream < STREAM_W'(NS));
        end
      end
      for (int i = 0; i < CMD_DEPTH; i++) begin
        if (cmd_live[i]) assert (cmd_slot[i] < GSLOT_W'(NG));
      end
      for (int i = 0; i < TAG_STAGES; i++) begin
        if (u_wr.u_wch.tag_valid[i]) assert (tag_slot_q[i] < GSLOT_W'(NG));
      end
      for (int i = 0; i < OUT_DEPTH; i++) begin
        if (out_live[i]) assert (out_slot[i] < GSLOT_W'(NG));
      end
      for (int i = 0; i < RESOLVE_STAGES; i++) begin
        if (u_wr.u_resp.resolve_pipe[i].valid) begin
          assert (u_wr.u_resp.resolve_pipe[i].stream < STREAM_W'(NS));
          assert (u_wr.u_resp.resolve_pipe[i].reason == RSN_EMITTED ||
                  u_wr.u_resp.resolve_pipe[i].reason == RSN_WINDOW ||
                  u_wr.u_resp.resolve_pipe[i].reason == RSN_BUS_ERROR ||
                  u_wr.u_resp.resolve_pipe[i].reason == RSN_RING_FULL);
        end
      end
    end
  end

  // Reachability of a reset in mid-traffic: a reset with a record accepted, a reset with
  // a burst issued and unanswered, and a record beat in the first cycle after a reset
  // with a record accepted
`ifdef FV_RESET
  logic reset_busy;

  always_ff @(posedge clk) begin
    if (init) begin
      reset_busy <= 1'b0;
    end else if (!rst_n && accepted != '0) begin
      reset_busy <= 1'b1;
    end
  end

  always_comb begin
    if (!init && !rst_n) begin
      cover (accepted != '0);
      cover (u_wr.outstanding != '0);
    end
    if (rst_n) cover (reset_busy && reset_before && rec_valid_in != '0);
  end
`endif

  // Reachability of the watched record's ways out, and of its last burst waiting for its
  // response. The cover task sends one record from the first cycle, on stream 0, with a
  // fixed configuration and a ring address at a page start or four beats before a page
  // end, and answers every burst as soon as it is due, with the memory ready and halt
  // low. Free timing makes each step past 25 take minutes, and one record reaches every
  // cover.
`ifdef FV_COVER
  localparam int SPLIT_ADDR = 'hfc0;

  bs_cfg_t cover_cfg;

  always_comb begin
    cover_cfg = '0;
    cover_cfg.enable = 1'b1;
    cover_cfg.weight = 8'd1;
    cover_cfg.ring_records = RING_IDX_W'(8);
    assume (awready && wready && !halt && watch);
    assume (cfg_in == {4{cover_cfg}} && out_epoch_in == '0 && cons_wr == '0);
    for (int e = 0; e < NE; e++) begin
      assume (rec_stream_in[e] == '0 && rec_epoch_in[e] == '0);
      if (!init) assume (rec_valid_in[e] == (e == 0 && !armed));
    end
    if (!init) assume (bvalid == (answerable[0] != '0));
    assume (u_wr.s3_addr == '0 || u_wr.s3_addr == ADDR_W'(SPLIT_ADDR));
  end
`endif

`ifndef FV_RESET
  always_comb begin
    if (rst_n) begin
      cover (w_at[NG+5+AW_DEPTH+:NS*MAX_BURSTS] != '0);
      cover (w_resolve && resolve.reason == RSN_EMITTED);
      cover (w_resolve && resolve.reason == RSN_WINDOW);
      cover (w_resolve && resolve.reason == RSN_RING_FULL);
      cover (w_resolve && resolve.reason == RSN_BUS_ERROR);
      cover (aw_hs && awlen != 8'(REC_BEATS - 1));
      cover (idle && armed && resolved);
    end
  end
`endif

endmodule
