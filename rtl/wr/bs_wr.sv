// Record writer. Engines fill record slots in per-engine RAMs, and complete records are
// picked by weighted round robin between streams, oldest first within a stream. A six-stage
// issue path forms the ring address, checks it against the stream's window and splits the
// record at a 4 KB boundary, then the bursts go out on one AXI ID per stream and the
// producer index advances when a record's responses are all OKAY. Match entries take turns
// with records into the same AW queue and go to a second ring per stream, and the record
// beats, commits and discards are tapped for the matcher.
module bs_wr
  import bs_pkg::*;
  import bs_wr_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int NUM_ENGINES = 3,
    parameter int AXI_ADDR_W = 40,
    parameter int AXI_ID_W = 2
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  bs_cfg_t         [NUM_STREAMS-1:0][           1:0] cfg,
    input  logic            [NUM_STREAMS-1:0][   EPOCH_W-1:0] out_epoch,
    input  logic                                              halt,
    output logic                                              idle,
           bs_rec_if.dst                                      rec          [NUM_ENGINES],
           bs_credit_if.src                                   credit,
    input  logic            [NUM_STREAMS-1:0]                 cons_wr,
    input  logic            [NUM_STREAMS-1:0][RING_IDX_W-1:0] cons_wr_idx,
    input  logic            [NUM_STREAMS-1:0][   EPOCH_W-1:0] cons_wr_epoch,
    output logic            [NUM_STREAMS-1:0][RING_IDX_W-1:0] prod_idx,
    output logic            [NUM_STREAMS-1:0][RING_IDX_W-1:0] cons_idx,
    output logic            [NUM_STREAMS-1:0][   EPOCH_W-1:0] ring_epoch,
    output bs_resolve_t                                       resolve,
    output logic            [NUM_STREAMS-1:0]                 ring_full_evt,
    output logic            [NUM_STREAMS-1:0]                 ring_thresh,
    output logic            [NUM_STREAMS-1:0]                 out_error,
    input  logic            [NUM_STREAMS-1:0]                 frame_done,
    input  logic            [NUM_STREAMS-1:0][    FTAG_W-1:0] frame_done_tag,
           bs_mtap_if.src                                     tap,
           bs_mentry_if.dst                                   mentry,
           bs_mring_if.wr                                     mring,
    output logic                                              awvalid,
    input  logic                                              awready,
    output logic            [   AXI_ID_W-1:0]                 awid,
    output logic            [ AXI_ADDR_W-1:0]                 awaddr,
    output logic            [            7:0]                 awlen,
    output logic            [            2:0]                 awsize,
    output logic            [            1:0]                 awburst,
    output logic                                              awlock,
    output logic            [            3:0]                 awcache,
    output logic            [            2:0]                 awprot,
    output logic            [            3:0]                 awqos,
    output logic                                              wvalid,
    input  logic                                              wready,
    output logic            [ AXI_DATA_W-1:0]                 wdata,
    output logic            [ AXI_STRB_W-1:0]                 wstrb,
    output logic                                              wlast,
    input  logic                                              bvalid,
    output logic                                              bready,
    input  logic            [   AXI_ID_W-1:0]                 bid,
    input  logic            [            1:0]                 bresp
);

  localparam int BURST_CNT_W = 4;
  localparam int AW_DEPTH = 4;
  localparam int OFFSET_W = RING_IDX_W + 7;
  localparam int PAGE_W = ADDR_W - 12;
  localparam logic [7:0] LAST_SINGLE_PAGE_BEAT = 8'd247;

  // Record intake
  logic       [MAX_ENGINES-1:0]                 rec_valid;
  logic       [MAX_ENGINES-1:0][    BEAT_W-1:0] rec_beat;
  logic       [MAX_ENGINES-1:0][    SLOT_W-1:0] rec_slot;
  rec_meta_t  [MAX_ENGINES-1:0]                 rec_meta;
  logic       [NUM_ENGINES-1:0][AXI_DATA_W-1:0] rec_data;
  logic       [NUM_ENGINES-1:0]                 ram_rd_en;
  logic       [ RAM_ADDR_W-1:0]                 ram_rd_addr;
  logic       [NUM_ENGINES-1:0][AXI_DATA_W-1:0] ram_rd_data;

  // Slot state
  logic       [  NUM_SLOTS-1:0]                 held;
  logic       [  NUM_SLOTS-1:0]                 complete;
  rec_meta_t  [  NUM_SLOTS-1:0]                 slot_meta;
  logic       [  NUM_SLOTS-1:0][ NUM_SLOTS-1:0] older;
  logic       [  NUM_SLOTS-1:0]                 slot_free;

  // Rings
  bs_cfg_t    [MAX_STREAMS-1:0]                 out_cfg;
  logic       [MAX_STREAMS-1:0][  WEIGHT_W-1:0] weight;
  logic       [MAX_STREAMS-1:0]                 ring_issue;
  logic       [NUM_STREAMS-1:0]                 ring_commit;
  logic       [NUM_STREAMS-1:0]                 ring_bus_error;
  /* verilator lint_off UNUSEDSIGNAL */
  // The record ring's next index is for the checker
  logic       [MAX_STREAMS-1:0][RING_IDX_W-1:0] alloc_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [MAX_STREAMS-1:0][RING_IDX_W-1:0] alloc_slot;
  logic       [MAX_STREAMS-1:0][    ADDR_W-1:0] ring_base;
  logic       [NUM_STREAMS-1:0][  RING_IDX_W:0] ring_fill;
  logic       [MAX_STREAMS-1:0]                 room;
  logic       [MAX_STREAMS-1:0]                 halted;
  logic       [MAX_STREAMS-1:0]                 out_room;

  // Match rings
  logic       [NUM_STREAMS-1:0]                 match_issue;
  logic       [NUM_STREAMS-1:0]                 match_commit;
  logic       [MAX_STREAMS-1:0][RING_IDX_W-1:0] match_alloc_slot;
  logic       [MAX_STREAMS-1:0][    ADDR_W-1:0] match_base;
  logic       [MAX_STREAMS-1:0]                 match_room;
  logic       [MAX_STREAMS-1:0][    ADDR_W-1:0] win_base;
  logic       [MAX_STREAMS-1:0][    ADDR_W-1:0] win_limit;
  /* verilator lint_off UNUSEDSIGNAL */
  // Consumer writes of match rings that are not built
  logic       [MAX_STREAMS-1:0]                 unbuilt_cons;
  /* verilator lint_on UNUSEDSIGNAL */

  // Arbitration
  logic       [MAX_STREAMS-1:0][ NUM_SLOTS-1:0] candidate;
  logic       [MAX_STREAMS-1:0]                 in_issue;
  logic                                         pick_valid;
  logic       [   STREAM_W-1:0]                 pick_stream;
  logic       [  NUM_SLOTS-1:0]                 pick_onehot;
  logic       [    GSLOT_W-1:0]                 pick_slot;

  // Issue pipeline
  logic                                         advance;
  logic                                         s1_valid;
  rec_tag_t                                     s1_tag;
  logic       [ RING_IDX_W-1:0]                 s1_slot;
  logic                                         s2_valid;
  rec_tag_t                                     s2_tag;
  logic       [   OFFSET_W-1:0]                 s2_offset;
  logic                                         s3_valid;
  rec_tag_t                                     s3_tag;
  logic       [     ADDR_W-1:0]                 s3_addr;
  logic                                         s4_valid;
  rec_tag_t                                     s4_tag;
  logic       [     ADDR_W-1:0]                 s4_addr;
  logic       [       ADDR_W:0]                 s4_end;
  logic                                         s4_low_ok;
  logic                                         s4_split;
  logic       [     BEAT_W-1:0]                 s4_first_beats;
  logic       [     ADDR_W-1:0]                 s4_page_next;
  logic                                         s5_valid;
  rec_tag_t                                     s5_tag;
  logic       [     ADDR_W-1:0]                 s5_addr;
  logic                                         s5_low_ok;
  logic                                         s5_high_ok;
  logic                                         s5_split;
  logic       [     BEAT_W-1:0]                 s5_first_beats;
  logic       [     ADDR_W-1:0]                 s5_page_next;

  // Decision
  logic                                         drop;
  bs_reason_e                                   drop_reason;
  logic                                         decide_blocked;
  logic                                         decide_go;
  logic                                         drop_go;
  logic                                         rec_push_req;
  logic                                         rec_hold;
  logic                                         entry_req;

  // Match entries
  logic                                         entry_push;
  logic       [   STREAM_W-1:0]                 entry_stream;
  logic       [     ADDR_W-1:0]                 entry_addr;
  logic                                         entry_data_full;
  logic       [NUM_STREAMS-1:0]                 entry_commit;
  logic       [NUM_STREAMS-1:0]                 entry_found;
  logic       [NUM_STREAMS-1:0]                 entry_fail;
  logic       [NUM_STREAMS-1:0]                 entry_written;
  logic       [NUM_STREAMS-1:0]                 entry_written_found;
  logic       [NUM_STREAMS-1:0]                 entry_drop_full;
  logic       [NUM_STREAMS-1:0]                 entry_drop_window;
  logic       [NUM_STREAMS-1:0]                 entry_drop_bus;
  logic       [NUM_STREAMS-1:0]                 entry_ended;
  logic       [NUM_STREAMS-1:0]                 entry_error;
  logic                                         entry_busy;

  // Address and write channels
  aw_entry_t                                    aw_in;
  aw_entry_t                                    aw_head;
  logic                                         aw_empty;
  logic                                         aw_full;
  logic                                         aw_pop;
  logic                                         aw_second;
  logic                                         aw_hs;
  logic                                         aw_rec_last;
  logic       [     BEAT_W-1:0]                 aw_beats;
  logic       [     BEAT_W-1:0]                 aw_first;
  logic       [BURST_CNT_W-1:0]                 outstanding;
  logic                                         w_release;
  logic       [   ENGINE_W-1:0]                 w_release_engine;
  logic       [     SLOT_W-1:0]                 w_release_slot;
  logic                                         wch_empty;
  logic                                         w_beat_valid;
  logic       [   STREAM_W-1:0]                 w_beat_stream;
  logic       [    EPOCH_W-1:0]                 w_beat_epoch;
  logic       [     BEAT_W-1:0]                 w_beat_num;

  // Responses
  b_entry_t                                     b_in;
  logic                                         b_hs;
  logic                                         b_resolve;
  logic       [MAX_STREAMS-1:0]                 b_empty;
  logic       [NUM_STREAMS-1:0]                 rec_discard;
  logic       [NUM_STREAMS-1:0]                 rec_out_error;
  logic                                         resolve_busy;
  logic       [NUM_ENGINES-1:0]                 release_valid;
  logic       [NUM_ENGINES-1:0][    SLOT_W-1:0] release_slot;

  // Record intake
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    assign rec_valid[e] = rec[e].valid;
    assign rec_beat[e]  = rec[e].beat;
    assign rec_slot[e]  = rec[e].slot;
    assign rec_meta[e]  = '{stream: rec[e].stream, frame: rec[e].frame, epoch: rec[e].epoch};
    assign rec_data[e]  = rec[e].data;
  end

  for (genvar e = NUM_ENGINES; e < MAX_ENGINES; e++) begin : g_no_engine
    assign rec_valid[e] = 1'b0;
    assign rec_beat[e]  = '0;
    assign rec_slot[e]  = '0;
    assign rec_meta[e]  = '0;
  end

  bs_wr_slots #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_slots (
      .clk           (clk),
      .rst_n         (rst_n),
      .rec_valid     (rec_valid),
      .rec_beat      (rec_beat),
      .rec_slot      (rec_slot),
      .rec_meta      (rec_meta),
      .rec_data      (rec_data),
      .rd_en         (ram_rd_en),
      .rd_addr       (ram_rd_addr),
      .rd_data       (ram_rd_data),
      .w_release     (w_release),
      .w_release_slot({w_release_engine, w_release_slot}),
      .drop          (drop_go),
      .drop_slot     ({s5_tag.engine, s5_tag.slot}),
      .pick_valid    (pick_valid),
      .pick_onehot   (pick_onehot),
      .held          (held),
      .complete      (complete),
      .slot_free     (slot_free),
      .slot_meta     (slot_meta),
      .older         (older)
  );

  // Rings
  // Unused ring outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_ring
    assign out_cfg[k] = cfg[k][out_epoch[k][0]];
    assign weight[k]  = out_cfg[k].weight;

    bs_wr_ring u_ring (
        .clk          (clk),
        .rst_n        (rst_n),
        .cfg_base     (out_cfg[k].ring_base),
        .cfg_records  (out_cfg[k].ring_records),
        .cfg_thresh   (out_cfg[k].ring_thresh),
        .out_epoch    (out_epoch[k]),
        .issue        (ring_issue[k]),
        .commit       (ring_commit[k]),
        .bus_error    (ring_bus_error[k]),
        .cons_wr      (cons_wr[k]),
        .cons_wr_idx  (cons_wr_idx[k]),
        .cons_wr_epoch(cons_wr_epoch[k]),
        .alloc_idx    (alloc_idx[k]),
        .alloc_slot   (alloc_slot[k]),
        .ring_base    (ring_base[k]),
        .prod_idx     (prod_idx[k]),
        .cons_idx     (cons_idx[k]),
        .ring_epoch   (ring_epoch[k]),
        .fill         (ring_fill[k]),
        .room         (room[k]),
        .full         (),
        .full_evt     (ring_full_evt[k]),
        .thresh       (ring_thresh[k]),
        .halted       (halted[k])
    );

    assign credit.ring_fill[k]  = ring_fill[k];
    assign credit.out_halted[k] = halted[k];

    // Match ring. Its halt is the record ring's, which the same bus errors set and the same
    // switch clears, so its own copy and its threshold outputs are left open.
    bs_wr_ring u_match_ring (
        .clk          (clk),
        .rst_n        (rst_n),
        .cfg_base     (out_cfg[k].match_base),
        .cfg_records  (out_cfg[k].match_size),
        .cfg_thresh   ('0),
        .out_epoch    (out_epoch[k]),
        .issue        (match_issue[k]),
        .commit       (match_commit[k]),
        .bus_error    (ring_bus_error[k]),
        .cons_wr      (mring.cons_wr[k]),
        .cons_wr_idx  (mring.cons_wr_idx[k]),
        .cons_wr_epoch(mring.cons_wr_epoch[k]),
        .alloc_idx    (),
        .alloc_slot   (match_alloc_slot[k]),
        .ring_base    (match_base[k]),
        .prod_idx     (mring.prod_idx[k]),
        .cons_idx     (mring.cons_idx[k]),
        .ring_epoch   (mring.ring_epoch[k]),
        .fill         (mring.fill[k]),
        .room         (match_room[k]),
        .full         (mring.full[k]),
        .full_evt     (),
        .thresh       (),
        .halted       ()
    );

    assign win_base[k]     = out_cfg[k].win_base;
    assign win_limit[k]    = out_cfg[k].win_limit;
    assign unbuilt_cons[k] = 1'b0;
  end
  /* verilator lint_on PINCONNECTEMPTY */

  for (genvar k = NUM_STREAMS; k < MAX_STREAMS; k++) begin : g_no_ring
    assign out_cfg[k]           = '0;
    assign weight[k]            = '0;
    assign alloc_idx[k]         = '0;
    assign alloc_slot[k]        = '0;
    assign ring_base[k]         = '0;
    assign room[k]              = 1'b0;
    assign halted[k]            = 1'b0;
    assign credit.ring_fill[k]  = '0;
    assign credit.out_halted[k] = 1'b0;
    assign match_alloc_slot[k]  = '0;
    assign match_base[k]        = '0;
    assign match_room[k]        = 1'b0;
    assign win_base[k]          = '0;
    assign win_limit[k]         = '0;
    assign mring.prod_idx[k]    = '0;
    assign mring.cons_idx[k]    = '0;
    assign mring.ring_epoch[k]  = '0;
    assign mring.fill[k]        = '0;
    assign mring.full[k]        = 1'b0;
    assign unbuilt_cons[k]      = mring.cons_wr[k] ^ (|mring.cons_wr_idx[k]) ^ (|mring.cons_wr_epoch[k]);
  end

  // Ring room and a pending place in the matcher
  assign out_room = room & tap.room;

  // Next record
  bs_wr_arb #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .complete   (complete),
      .slot_meta  (slot_meta),
      .older      (older),
      .weight     (weight),
      .room       (out_room),
      .halted     (halted),
      .halt       (halt),
      .ring_issue (ring_issue),
      .advance    (advance),
      .done       (decide_go),
      .done_stream(s5_tag.stream),
      .candidate  (candidate),
      .pick_valid (pick_valid),
      .pick_stream(pick_stream),
      .pick_onehot(pick_onehot),
      .pick_slot  (pick_slot),
      .in_issue   (in_issue)
  );

  // Issue pipeline
  assign advance = !s5_valid || decide_go;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
    end else if (advance) begin
      s1_valid <= pick_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      // Ring slot of the stream's next index
      s1_tag <= '{
          stream: pick_stream,
          engine: pick_slot[GSLOT_W-1:SLOT_W],
          slot: pick_slot[SLOT_W-1:0],
          frame: slot_meta[pick_slot].frame,
          epoch: slot_meta[pick_slot].epoch,
          no_room: !out_room[pick_stream]
      };
      s1_slot <= alloc_slot[pick_stream];

      // Offset slot * 144
      s2_tag <= s1_tag;
      s2_offset <= (OFFSET_W'(s1_slot) << 7) + (OFFSET_W'(s1_slot) << 4);

      // Address
      s3_tag <= s2_tag;
      s3_addr <= ring_base[s2_tag.stream] + ADDR_W'(s2_offset);

      // End address, lower window bound and 4 KB split
      s4_tag <= s3_tag;
      s4_addr <= s3_addr;
      s4_end <= (ADDR_W + 1)'(s3_addr) + (ADDR_W + 1)'(REC_BYTES);
      s4_low_ok <= (s3_addr >= out_cfg[s3_tag.stream].win_base);
      s4_split <= (s3_addr[11:4] > LAST_SINGLE_PAGE_BEAT);
      s4_first_beats <= BEAT_W'(9'd256 - 9'(s3_addr[11:4]));
      s4_page_next <= {s3_addr[ADDR_W-1:12] + PAGE_W'(1), 12'h000};

      // Upper window bound
      s5_tag <= s4_tag;
      s5_addr <= s4_addr;
      s5_low_ok <= s4_low_ok;
      s5_high_ok <= (s4_end <= (ADDR_W + 1)'(out_cfg[s4_tag.stream].win_limit));
      s5_split <= s4_split;
      s5_first_beats <= s4_first_beats;
      s5_page_next <= s4_page_next;
    end
  end

  // Decision. A drop waits for a cycle free of responses and W releases, because it
  // shares the resolve and release outputs with them.
  always_comb begin
    drop = 1'b1;
    drop_reason = RSN_RING_FULL;
    if (halted[s5_tag.stream]) begin
      drop_reason = RSN_BUS_ERROR;
    end else if (!(s5_low_ok && s5_high_ok)) begin
      drop_reason = RSN_WINDOW;
    end else if (!s5_tag.no_room) begin
      drop = 1'b0;
    end
  end

  assign rec_push_req = s5_valid && !drop && !aw_full;
  assign decide_blocked = drop ? (b_resolve || w_release) : (aw_full || rec_hold);
  assign decide_go = s5_valid && !decide_blocked;
  assign drop_go = decide_go && drop;

  always_comb begin
    for (int k = 0; k < MAX_STREAMS; k++) begin
      ring_issue[k] = decide_go && !drop && (32'(s5_tag.stream) == k);
    end
  end

  // Match entries
  bs_wr_entry #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_entry (
      .clk          (clk),
      .rst_n        (rst_n),
      .mentry_valid (mentry.valid),
      .mentry_stream(mentry.stream),
      .mentry_ready (mentry.ready),
      .alloc_slot   (match_alloc_slot),
      .match_base   (match_base),
      .win_base     (win_base),
      .win_limit    (win_limit),
      .room         (match_room),
      .halted       (halted),
      .aw_full      (aw_full),
      .data_full    (entry_data_full),
      .rec_push_req (rec_push_req),
      .entry_req    (entry_req),
      .rec_hold     (rec_hold),
      .entry_push   (entry_push),
      .entry_stream (entry_stream),
      .entry_addr   (entry_addr),
      .ring_issue   (match_issue),
      .entry_commit (entry_commit),
      .entry_found  (entry_found),
      .entry_fail   (entry_fail),
      .written      (entry_written),
      .found        (entry_written_found),
      .drop_full    (entry_drop_full),
      .drop_window  (entry_drop_window),
      .drop_bus     (entry_drop_bus),
      .ended        (entry_ended),
      .error        (entry_error),
      .busy         (entry_busy)
  );

  for (genvar k = 0; k < MAX_STREAMS; k++) begin : g_entry_events
    if (k < NUM_STREAMS) begin : g_used
      assign mring.written[k]     = entry_written[k];
      assign mring.found[k]       = entry_written_found[k];
      assign mring.drop_full[k]   = entry_drop_full[k];
      assign mring.drop_window[k] = entry_drop_window[k];
      assign mring.drop_bus[k]    = entry_drop_bus[k];
      assign mentry.ended[k]      = entry_ended[k];
    end else begin : g_unused
      assign mring.written[k]     = 1'b0;
      assign mring.found[k]       = 1'b0;
      assign mring.drop_full[k]   = 1'b0;
      assign mring.drop_window[k] = 1'b0;
      assign mring.drop_bus[k]    = 1'b0;
      assign mentry.ended[k]      = 1'b0;
    end
  end

  assign match_commit = entry_commit;

  // Address queue
  always_comb begin
    aw_in = '{
        match_entry: 1'b0,
        found: 1'b0,
        tag: s5_tag,
        addr: s5_addr,
        page_next: s5_page_next,
        split: s5_split,
        first_beats: s5_first_beats
    };
    if (entry_push) begin
      aw_in = '0;
      aw_in.match_entry = 1'b1;
      aw_in.found = mentry.entry.flags[MFLAG_FOUND];
      aw_in.tag.stream = entry_stream;
      aw_in.addr = entry_addr;
    end
  end

  // Unused status outputs of the FIFO are left open
  /* verilator lint_off PINCONNECTEMPTY */
  bs_wr_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     ((decide_go && !drop) || entry_push),
      .push_data(aw_in),
      .pop      (aw_pop),
      .head     (aw_head),
      .empty    (aw_empty),
      .full     (aw_full),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign aw_rec_last = !aw_head.split || aw_second;
  assign aw_first = aw_second ? aw_head.first_beats : '0;
  always_comb begin
    if (aw_head.match_entry) begin
      aw_beats = BEAT_W'(1);
    end else if (!aw_head.split) begin
      aw_beats = BEAT_W'(REC_BEATS);
    end else if (aw_second) begin
      aw_beats = BEAT_W'(REC_BEATS) - aw_head.first_beats;
    end else begin
      aw_beats = aw_head.first_beats;
    end
  end

  assign awvalid = rst_n && !aw_empty && (outstanding < BURST_CNT_W'(MAX_BURSTS));
  assign aw_hs = awvalid && awready;
  assign aw_pop = aw_hs && aw_rec_last;
  // The FIFO storage has no reset, so the payload is held at zero while nothing waits to
  // keep the port known from reset on.
  assign awid = aw_empty ? '0 : AXI_ID_W'(aw_head.tag.stream);
  assign awaddr = aw_empty ? '0 : AXI_ADDR_W'(aw_second ? aw_head.page_next : aw_head.addr);
  assign awlen = aw_empty ? '0 : 8'(aw_beats - 1'b1);
  assign awsize = 3'd4;
  assign awburst = 2'b01;
  assign awlock = 1'b0;
  assign awcache = 4'b0011;
  assign awprot = 3'b000;
  assign awqos = 4'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_second   <= 1'b0;
      outstanding <= '0;
    end else begin
      if (aw_hs) begin
        aw_second <= !aw_rec_last;
      end
      outstanding <= outstanding + BURST_CNT_W'(aw_hs) - BURST_CNT_W'(b_hs);
    end
  end

  bs_wr_wch #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_wch (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_push      (aw_hs),
      .cmd_engine    (aw_head.tag.engine),
      .cmd_slot      (aw_head.tag.slot),
      .cmd_first     (aw_first),
      .cmd_beats     (aw_beats),
      .cmd_rec_last  (aw_rec_last && !aw_head.match_entry),
      .cmd_match_entry(aw_head.match_entry),
      .cmd_stream    (aw_head.tag.stream),
      .cmd_epoch     (aw_head.tag.epoch),
      .entry_push    (entry_push),
      .entry_data    (mentry.entry),
      .entry_full    (entry_data_full),
      .rd_en         (ram_rd_en),
      .rd_addr       (ram_rd_addr),
      .rd_data       (ram_rd_data),
      .wvalid        (wvalid),
      .wready        (wready),
      .wdata         (wdata),
      .wlast         (wlast),
      .release_valid (w_release),
      .release_engine(w_release_engine),
      .release_slot  (w_release_slot),
      .beat_valid    (w_beat_valid),
      .beat_stream   (w_beat_stream),
      .beat_epoch    (w_beat_epoch),
      .beat_num      (w_beat_num),
      .empty         (wch_empty)
  );

  assign wstrb = '1;

  // Responses, resolves and slot release
  assign b_in = '{
          match_entry: aw_head.match_entry,
          found: aw_head.found,
          rec_last: aw_rec_last && !aw_head.match_entry,
          frame: aw_head.tag.frame,
          epoch: aw_head.tag.epoch
      };

  bs_wr_resp #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_ENGINES(NUM_ENGINES),
      .AXI_ID_W   (AXI_ID_W)
  ) u_resp (
      .clk             (clk),
      .rst_n           (rst_n),
      .aw_hs           (aw_hs),
      .aw_stream       (aw_head.tag.stream),
      .aw_entry        (b_in),
      .bvalid          (bvalid),
      .bready          (bready),
      .bid             (bid),
      .bresp           (bresp),
      .drop            (drop_go),
      .drop_tag        (s5_tag),
      .drop_reason     (drop_reason),
      .w_release       (w_release),
      .w_release_engine(w_release_engine),
      .w_release_slot  (w_release_slot),
      .halted          (halted),
      .b_hs            (b_hs),
      .b_resolve       (b_resolve),
      .ring_commit     (ring_commit),
      .ring_bus_error  (ring_bus_error),
      .rec_discard     (rec_discard),
      .entry_commit    (entry_commit),
      .entry_found     (entry_found),
      .entry_fail      (entry_fail),
      .b_empty         (b_empty),
      .resolve         (resolve),
      .resolve_busy    (resolve_busy),
      .out_error       (rec_out_error),
      .release_valid   (release_valid),
      .release_slot    (release_slot)
  );

  for (genvar e = 0; e < MAX_ENGINES; e++) begin : g_release
    if (e < NUM_ENGINES) begin : g_used
      assign credit.release_valid[e] = release_valid[e];
      assign credit.release_slot[e]  = release_slot[e];
    end else begin : g_unused
      assign credit.release_valid[e] = 1'b0;
      assign credit.release_slot[e]  = '0;
    end
  end

  assign out_error = rec_out_error | entry_error;

  // Matcher tap
  bs_wr_tap #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_tap (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_valid    (w_beat_valid),
      .beat_stream   (w_beat_stream),
      .beat_epoch    (w_beat_epoch),
      .beat_num      (w_beat_num),
      .beat_data     (wdata),
      .ring_issue    (ring_issue[NUM_STREAMS-1:0]),
      .ring_commit   (ring_commit),
      .prod_idx      (prod_idx),
      .rec_discard   (rec_discard),
      .frame_done    (frame_done),
      .frame_done_tag(frame_done_tag),
      .tap           (tap)
  );

  // Idle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle <= 1'b0;
    end else begin
      idle <= (held == '0) && (outstanding == '0) && aw_empty && wch_empty
          && !(s1_valid || s2_valid || s3_valid || s4_valid || s5_valid)
          && !resolve_busy && (&b_empty) && !entry_busy;
    end
  end

endmodule
