// Record writer. Engines fill record slots in per-engine RAMs, and complete records are
// picked by weighted round robin between streams, oldest first within a stream. A six-stage
// issue path forms the ring address, checks it against the stream's window and splits the
// record at a 4 KB boundary, then the bursts go out on one AXI ID per stream and the
// producer index advances when a record's responses are all OKAY.
module bs_wr
  import bs_pkg::*;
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

  // Internal arrays cover every stream and slot number, so that any index is in range
  localparam int GSLOT_W = ENGINE_W + SLOT_W;
  localparam int NUM_SLOTS = 1 << GSLOT_W;
  localparam int RAM_ADDR_W = SLOT_W + BEAT_W;
  localparam int RAM_DEPTH = 1 << RAM_ADDR_W;
  localparam int MAX_BURSTS = 8;
  localparam int BURST_CNT_W = 4;
  localparam int AW_DEPTH = 4;
  localparam int OFFSET_W = RING_IDX_W + 7;
  localparam int PAGE_W = ADDR_W - 12;
  localparam int RESOLVE_LAT = 3;
  localparam logic [7:0] LAST_SINGLE_PAGE_BEAT = 8'd247;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [ENGINE_W-1:0] engine;
    logic [SLOT_W-1:0]   slot;
    logic [FTAG_W-1:0]   frame;
    logic [EPOCH_W-1:0]  epoch;
    logic                no_room;
  } rec_tag_t;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [FTAG_W-1:0]   frame;
    logic [EPOCH_W-1:0]  epoch;
  } rec_meta_t;

  typedef struct packed {
    rec_tag_t          tag;
    logic [ADDR_W-1:0] addr;
    logic [ADDR_W-1:0] page_next;
    logic              split;
    logic [BEAT_W-1:0] first_beats;
  } aw_entry_t;

  typedef struct packed {
    logic               rec_last;
    logic [FTAG_W-1:0]  frame;
    logic [EPOCH_W-1:0] epoch;
  } b_entry_t;

  // Record intake
  logic        [MAX_ENGINES-1:0]                 rec_valid;
  logic        [MAX_ENGINES-1:0][    BEAT_W-1:0] rec_beat;
  logic        [MAX_ENGINES-1:0][    SLOT_W-1:0] rec_slot;
  rec_meta_t   [MAX_ENGINES-1:0]                 rec_meta;
  logic        [NUM_ENGINES-1:0]                 ram_rd_en;
  logic        [ RAM_ADDR_W-1:0]                 ram_rd_addr;
  logic        [NUM_ENGINES-1:0][AXI_DATA_W-1:0] ram_rd_data;

  // Slot state
  logic        [  NUM_SLOTS-1:0]                 held;
  logic        [  NUM_SLOTS-1:0]                 complete;
  logic        [  NUM_SLOTS-1:0]                 completing;
  rec_meta_t   [  NUM_SLOTS-1:0]                 slot_meta;
  logic        [  NUM_SLOTS-1:0][ NUM_SLOTS-1:0] older;
  logic        [  NUM_SLOTS-1:0]                 slot_free;

  // Rings
  bs_cfg_t     [MAX_STREAMS-1:0]                 out_cfg;
  logic        [MAX_STREAMS-1:0]                 ring_issue;
  logic        [NUM_STREAMS-1:0]                 ring_commit;
  logic        [NUM_STREAMS-1:0]                 ring_bus_error;
  logic        [MAX_STREAMS-1:0][RING_IDX_W-1:0] alloc_slot;
  logic        [MAX_STREAMS-1:0][    ADDR_W-1:0] ring_base;
  logic        [NUM_STREAMS-1:0][  RING_IDX_W:0] ring_fill;
  logic        [MAX_STREAMS-1:0]                 room;
  logic        [MAX_STREAMS-1:0]                 halted;

  // Arbitration
  logic        [MAX_STREAMS-1:0][ NUM_SLOTS-1:0] candidate;
  logic        [MAX_STREAMS-1:0][ NUM_SLOTS-1:0] oldest;
  logic        [MAX_STREAMS-1:0]                 available;
  logic        [MAX_STREAMS-1:0]                 eligible;
  logic        [MAX_STREAMS-1:0]                 in_issue;
  logic        [MAX_STREAMS-1:0][           1:0] settle;
  logic        [   STREAM_W-1:0]                 turn;
  logic        [   WEIGHT_W-1:0]                 turn_used;
  logic        [   WEIGHT_W-1:0]                 turn_weight;
  logic                                          stay;
  logic        [     STREAM_W:0]                 next;
  logic                                          pick_valid;
  logic        [   STREAM_W-1:0]                 pick_stream;
  logic        [  NUM_SLOTS-1:0]                 pick_onehot;
  logic        [    GSLOT_W-1:0]                 pick_slot;

  // Issue pipeline
  logic                                          advance;
  logic                                          s1_valid;
  rec_tag_t                                      s1_tag;
  logic        [ RING_IDX_W-1:0]                 s1_slot;
  logic                                          s2_valid;
  rec_tag_t                                      s2_tag;
  logic        [   OFFSET_W-1:0]                 s2_offset;
  logic                                          s3_valid;
  rec_tag_t                                      s3_tag;
  logic        [     ADDR_W-1:0]                 s3_addr;
  logic                                          s4_valid;
  rec_tag_t                                      s4_tag;
  logic        [     ADDR_W-1:0]                 s4_addr;
  logic        [       ADDR_W:0]                 s4_end;
  logic                                          s4_low_ok;
  logic                                          s4_split;
  logic        [     BEAT_W-1:0]                 s4_first_beats;
  logic        [     ADDR_W-1:0]                 s4_page_next;
  logic                                          s5_valid;
  rec_tag_t                                      s5_tag;
  logic        [     ADDR_W-1:0]                 s5_addr;
  logic                                          s5_low_ok;
  logic                                          s5_high_ok;
  logic                                          s5_split;
  logic        [     BEAT_W-1:0]                 s5_first_beats;
  logic        [     ADDR_W-1:0]                 s5_page_next;

  // Decision
  logic                                          drop;
  bs_reason_e                                    drop_reason;
  logic                                          decide_blocked;
  logic                                          decide_go;
  logic                                          drop_go;

  // Address and write channels
  aw_entry_t                                     aw_in;
  aw_entry_t                                     aw_head;
  logic                                          aw_empty;
  logic                                          aw_full;
  logic                                          aw_pop;
  logic                                          aw_second;
  logic                                          aw_hs;
  logic                                          aw_rec_last;
  logic        [     BEAT_W-1:0]                 aw_beats;
  logic        [     BEAT_W-1:0]                 aw_first;
  logic        [BURST_CNT_W-1:0]                 outstanding;
  logic                                          w_release;
  logic        [   ENGINE_W-1:0]                 w_release_engine;
  logic        [     SLOT_W-1:0]                 w_release_slot;
  logic                                          wch_empty;

  // Responses
  logic                                          bready_q;
  logic                                          b_hs;
  logic        [   STREAM_W-1:0]                 b_stream;
  logic                                          b_error;
  b_entry_t                                      b_in;
  b_entry_t                                      b_entry;
  b_entry_t    [MAX_STREAMS-1:0]                 b_head;
  logic        [NUM_STREAMS-1:0]                 b_push;
  logic        [NUM_STREAMS-1:0]                 b_pop;
  logic        [MAX_STREAMS-1:0]                 b_empty;
  logic        [MAX_STREAMS-1:0]                 rec_error;
  logic                                          b_resolve;
  logic                                          b_emitted;
  bs_resolve_t                                   resolve_in;
  bs_resolve_t [RESOLVE_LAT-1:0]                 resolve_pipe;

  // Slot release
  logic        [NUM_ENGINES-1:0]                 release_valid;
  logic        [NUM_ENGINES-1:0][    SLOT_W-1:0] release_slot;

  // Record RAMs, one per engine
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    assign rec_valid[e] = rec[e].valid;
    assign rec_beat[e]  = rec[e].beat;
    assign rec_slot[e]  = rec[e].slot;
    assign rec_meta[e]  = '{stream: rec[e].stream, frame: rec[e].frame, epoch: rec[e].epoch};

    bs_ram_1r1w #(
        .DEPTH (RAM_DEPTH),
        .WIDTH (AXI_DATA_W),
        .RD_LAT(2)
    ) u_ram (
        .clk    (clk),
        .wr_en  (rec[e].valid),
        .wr_addr({rec[e].slot, rec[e].beat}),
        .wr_data(rec[e].data),
        .rd_en  (ram_rd_en[e]),
        .rd_addr(ram_rd_addr),
        .rd_data(ram_rd_data[e])
    );
  end

  for (genvar e = NUM_ENGINES; e < MAX_ENGINES; e++) begin : g_no_engine
    assign rec_valid[e] = 1'b0;
    assign rec_beat[e]  = '0;
    assign rec_slot[e]  = '0;
    assign rec_meta[e]  = '0;
  end

  // Slot state
  always_comb begin
    for (int g = 0; g < NUM_SLOTS; g++) begin
      completing[g] = rec_valid[g/CREDITS_PER_ENGINE]
          && (32'(rec_slot[g/CREDITS_PER_ENGINE]) == g % CREDITS_PER_ENGINE)
          && (32'(rec_beat[g/CREDITS_PER_ENGINE]) == REC_BEATS - 1);
    end
  end

  always_comb begin
    slot_free = '0;
    if (w_release) begin
      slot_free[{w_release_engine, w_release_slot}] = 1'b1;
    end
    if (drop_go) begin
      slot_free[{s5_tag.engine, s5_tag.slot}] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held     <= '0;
      complete <= '0;
    end else begin
      for (int g = 0; g < NUM_SLOTS; g++) begin
        if (rec_valid[g/CREDITS_PER_ENGINE]
            && (32'(rec_slot[g/CREDITS_PER_ENGINE]) == g % CREDITS_PER_ENGINE)
            && (rec_beat[g/CREDITS_PER_ENGINE] == '0)) begin
          held[g] <= 1'b1;
        end else if (slot_free[g]) begin
          held[g] <= 1'b0;
        end

        if (completing[g]) begin
          complete[g] <= 1'b1;
        end else if (pick_valid && pick_onehot[g]) begin
          complete[g] <= 1'b0;
        end
      end
    end
  end

  // Age order: older[g][j] is set while j completed before g
  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_SLOTS; g++) begin
      if (completing[g]) begin
        slot_meta[g] <= rec_meta[g/CREDITS_PER_ENGINE];
        for (int j = 0; j < NUM_SLOTS; j++) begin
          older[g][j] <= complete[j]
              || (completing[j] && (j / CREDITS_PER_ENGINE < g / CREDITS_PER_ENGINE));
        end
      end else begin
        older[g] <= older[g] & ~completing;
      end
    end
  end

  // Rings
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_ring
    assign out_cfg[k] = cfg[k][out_epoch[k][0]];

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
        .alloc_slot   (alloc_slot[k]),
        .ring_base    (ring_base[k]),
        .prod_idx     (prod_idx[k]),
        .cons_idx     (cons_idx[k]),
        .ring_epoch   (ring_epoch[k]),
        .fill         (ring_fill[k]),
        .room         (room[k]),
        .full_evt     (ring_full_evt[k]),
        .thresh       (ring_thresh[k]),
        .halted       (halted[k])
    );

    assign credit.ring_fill[k]  = ring_fill[k];
    assign credit.out_halted[k] = halted[k];
  end

  for (genvar k = NUM_STREAMS; k < MAX_STREAMS; k++) begin : g_no_ring
    assign out_cfg[k]           = '0;
    assign alloc_slot[k]        = '0;
    assign ring_base[k]         = '0;
    assign room[k]              = 1'b0;
    assign halted[k]            = 1'b0;
    assign credit.ring_fill[k]  = '0;
    assign credit.out_halted[k] = 1'b0;
  end

  // Oldest complete record of each stream
  always_comb begin
    for (int k = 0; k < MAX_STREAMS; k++) begin
      for (int g = 0; g < NUM_SLOTS; g++) begin
        candidate[k][g] = complete[g] && (32'(slot_meta[g].stream) == k);
      end
      for (int g = 0; g < NUM_SLOTS; g++) begin
        oldest[k][g] = candidate[k][g] && ((older[g] & candidate[k]) == '0);
      end
      available[k] = (candidate[k] != '0) && (room[k] || halt || halted[k]);
      eligible[k]  = available[k] && !in_issue[k] && (settle[k] == '0);
    end
  end

  // Weighted round robin between streams
  assign turn_weight = (out_cfg[turn].weight == '0) ? WEIGHT_W'(1) : out_cfg[turn].weight;
  assign stay = available[turn] && (turn_used < turn_weight);

  always_comb begin
    pick_stream = turn;
    pick_valid  = 1'b0;
    next        = '0;
    if (stay) begin
      pick_valid = advance && eligible[turn];
    end else begin
      for (int i = NUM_STREAMS; i >= 1; i--) begin
        next = (STREAM_W + 1)'(turn) + (STREAM_W + 1)'(i);
        if (32'(next) >= NUM_STREAMS) begin
          next = next - (STREAM_W + 1)'(NUM_STREAMS);
        end
        if (eligible[next[STREAM_W-1:0]]) begin
          pick_stream = next[STREAM_W-1:0];
          pick_valid  = advance;
        end
      end
    end
  end

  always_comb begin
    pick_onehot = oldest[pick_stream];
    pick_slot   = '0;
    for (int g = 0; g < NUM_SLOTS; g++) begin
      if (pick_onehot[g]) begin
        pick_slot = GSLOT_W'(g);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn      <= '0;
      turn_used <= '0;
    end else if (pick_valid) begin
      turn      <= pick_stream;
      turn_used <= stay ? turn_used + 1'b1 : WEIGHT_W'(1);
    end
  end

  // One record per stream in the issue path, and two more cycles for its room to settle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_issue <= '0;
      settle   <= '0;
    end else begin
      for (int k = 0; k < MAX_STREAMS; k++) begin
        if (pick_valid && (32'(pick_stream) == k)) begin
          in_issue[k] <= 1'b1;
        end else if (decide_go && (32'(s5_tag.stream) == k)) begin
          in_issue[k] <= 1'b0;
        end
        if (ring_issue[k]) begin
          settle[k] <= 2'd2;
        end else if (settle[k] != '0) begin
          settle[k] <= settle[k] - 1'b1;
        end
      end
    end
  end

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
          no_room: !room[pick_stream]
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

  assign decide_blocked = drop ? (b_resolve || w_release) : aw_full;
  assign decide_go = s5_valid && !decide_blocked;
  assign drop_go = decide_go && drop;

  always_comb begin
    for (int k = 0; k < MAX_STREAMS; k++) begin
      ring_issue[k] = decide_go && !drop && (32'(s5_tag.stream) == k);
    end
  end

  // Address queue
  assign aw_in = '{
          tag: s5_tag,
          addr: s5_addr,
          page_next: s5_page_next,
          split: s5_split,
          first_beats: s5_first_beats
      };

  // Unused status outputs of the FIFO are left open
  /* verilator lint_off PINCONNECTEMPTY */
  bs_wr_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (decide_go && !drop),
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
    if (!aw_head.split) begin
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
  assign awid = AXI_ID_W'(aw_head.tag.stream);
  assign awaddr = AXI_ADDR_W'(aw_second ? aw_head.page_next : aw_head.addr);
  assign awlen = 8'(aw_beats - 1'b1);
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
      .cmd_rec_last  (aw_rec_last),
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
      .empty         (wch_empty)
  );

  assign wstrb = '1;

  // Outstanding bursts per stream, in AW order
  // Handshakes stop as soon as rst_n falls, before the reset edge
  assign bready = bready_q && rst_n;
  assign b_hs = bvalid && bready;
  assign b_stream = STREAM_W'(bid);
  assign b_error = (bresp != RESP_OKAY);

  assign b_in = '{rec_last: aw_rec_last, frame: aw_head.tag.frame, epoch: aw_head.tag.epoch};

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_bq
    assign b_push[k] = aw_hs && (32'(aw_head.tag.stream) == k);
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
        .push_data(b_in),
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

  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      ring_commit[k] = b_resolve && b_emitted && (32'(b_stream) == k);
      ring_bus_error[k] = b_hs && b_error && (32'(b_stream) == k);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_error <= '0;
      bready_q  <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      if (b_hs) begin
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
    end else if (drop_go) begin
      resolve_in = '{
          valid: 1'b1,
          stream: s5_tag.stream,
          frame: s5_tag.frame,
          epoch: s5_tag.epoch,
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
        end else if (drop_go && (32'(s5_tag.engine) == e)) begin
          release_valid[e] <= 1'b1;
          release_slot[e]  <= s5_tag.slot;
        end
      end
    end
  end

  for (genvar e = 0; e < MAX_ENGINES; e++) begin : g_release
    if (e < NUM_ENGINES) begin : g_used
      assign credit.release_valid[e] = release_valid[e];
      assign credit.release_slot[e]  = release_slot[e];
    end else begin : g_unused
      assign credit.release_valid[e] = 1'b0;
      assign credit.release_slot[e]  = '0;
    end
  end

  // Idle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle <= 1'b0;
    end else begin
      idle <= (held == '0) && (outstanding == '0) && aw_empty && wch_empty
          && !(s1_valid || s2_valid || s3_valid || s4_valid || s5_valid)
          && (resolve_pipe == '0) && !resolve_in.valid && (&b_empty);
    end
  end

endmodule
