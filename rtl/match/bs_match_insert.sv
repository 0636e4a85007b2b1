// Insert stage. The pending heads of the streams are judged a cycle ahead against their
// region tables, and one head per cycle is taken in round robin: a record that is not
// stored or was discarded leaves at once, a stored one reserves its slot and starts an
// insert. The insert reads the nine words of the record, reads the bucket head, and
// writes the entry and the new head in one cycle, after which the next insert may start.
module bs_match_insert
  import bs_pkg::*;
  import bs_match_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int MAX_WIDTH = 1280,
    parameter int MAX_HEIGHT = 800,
    parameter int MATCH_PTS = 2560,
    localparam int BX_W = bucket_x_w(MAX_WIDTH),
    localparam int BY_W = bucket_y_w(MAX_HEIGHT),
    localparam int ER_ADDR_W = $clog2(MATCH_REGIONS * MATCH_PTS),
    localparam int HR_ADDR_W = MREGION_W + BY_W + BX_W
) (
    input logic                           clk,
    input logic                           rst_n,
    input bs_cfg_t [NUM_STREAMS-1:0][1:0] cfg,

    // Pending queue
    input  pend_head_t [ NUM_STREAMS-1:0] head,
    output logic       [ NUM_STREAMS-1:0] pop,
    output logic       [ NUM_STREAMS-1:0] not_stored,
    output logic                          pend_rd_en,
    output logic       [    STREAM_W-1:0] pend_rd_stream,
    output logic       [PEND_PLACE_W-1:0] pend_rd_place,
    output logic       [      BEAT_W-1:0] pend_rd_word,
    input  logic       [ PEND_WORD_W-1:0] pend_rd_data,

    // Regions
    input  region_t [NUM_STREAMS-1:0][MATCH_REGIONS-1:0] regions,
    input  logic    [NUM_STREAMS-1:0][  FRAME_NUM_W-1:0] next_marker,
    output logic                                         rsv_valid,
    output logic    [   STREAM_W-1:0]                    rsv_stream,
    output logic    [  MREGION_W-1:0]                    rsv_region,
    output logic                                         rsv_take,
    output logic    [FRAME_NUM_W-1:0]                    rsv_frame,
    output logic    [    EPOCH_W-1:0]                    rsv_epoch,
    output logic                                         ns_valid,
    output logic    [   STREAM_W-1:0]                    ns_stream,
    output logic    [FRAME_NUM_W-1:0]                    ns_frame,
    output logic    [            1:0]                    flight_valid,
    output logic    [            1:0][     STREAM_W-1:0] flight_stream,
    output logic    [            1:0][  FRAME_NUM_W-1:0] flight_frame,

    // Query order
    input  logic [NUM_STREAMS-1:0]      order_room,
    output logic [NUM_STREAMS-1:0][1:0] query_pending,
    output logic                        push_valid,
    output logic [   STREAM_W-1:0]      push_stream,
    output logic [  MREGION_W-1:0]      push_region,
    output logic [    MSLOT_W-1:0]      push_slot,

    // Table RAMs
    input  logic                         eng_hr_en,
    input  logic       [   STREAM_W-1:0] eng_hr_stream,
    output logic                         hr_en,
    output logic       [   STREAM_W-1:0] hr_stream,
    output logic       [  HR_ADDR_W-1:0] hr_addr,
    input  head_row_t  [NUM_STREAMS-1:0] hr_data,
    output logic       [NUM_STREAMS-1:0] hw_en,
    output logic       [  HR_ADDR_W-1:0] hw_addr,
    output head_row_t                    hw_data,
    output logic       [NUM_STREAMS-1:0] ew_en,
    output logic       [  ER_ADDR_W-1:0] ew_addr,
    output entry_row_t                   ew_data
);

  localparam int DESC_WORDS = PEND_WORDS - 1;

  // Judgement of the heads
  logic        [NUM_STREAMS-1:0]                judged;
  ins_action_e [NUM_STREAMS-1:0]                action;
  logic        [NUM_STREAMS-1:0][MREGION_W-1:0] target_region;
  logic        [NUM_STREAMS-1:0][  MSLOT_W-1:0] target_slot;
  logic        [NUM_STREAMS-1:0][ER_ADDR_W-1:0] target_addr;

  // Pick
  logic        [NUM_STREAMS-1:0]                eligible;
  logic        [NUM_STREAMS-1:0]                pick;
  logic        [   STREAM_W-1:0]                turn;
  logic                                         pick_store;
  logic        [   STREAM_W-1:0]                pick_stream;
  logic                                         store_free;

  // Inserts in progress: one reading its words, one waiting for its head and write
  typedef struct packed {
    logic [STREAM_W-1:0]    stream;
    logic [MREGION_W-1:0]   region;
    logic [MSLOT_W-1:0]     slot;
    logic [RING_IDX_W-1:0]  ring_idx;
    logic [FRAME_NUM_W-1:0] frame_num;
    logic                   bank;
    logic [ER_ADDR_W-1:0]   entry_addr;
  } ins_ctx_t;

  ins_ctx_t                                      rd_ctx;
  logic      [PEND_PLACE_W-1:0]                  rd_place;
  logic                                          rd_busy;
  ins_ctx_t                                      wr_ctx;
  logic                                          wr_busy;
  logic                                          hdr_now;

  // Word reads and their arrival
  logic      [      BEAT_W-1:0]                  rd_count;
  logic      [             1:0]                  rd_pipe_valid;
  logic      [             1:0][     BEAT_W-1:0] rd_pipe_word;
  logic                                          arr_valid;
  logic      [      BEAT_W-1:0]                  arr_word;
  logic      [  DESC_WORDS-1:0][PEND_WORD_W-1:0] words;
  logic                                          desc_done;
  logic                                          last_now;
  logic                                          desc_ready;
  logic      [     COORD_W-1:0]                  hdr_x;
  logic      [     COORD_W-1:0]                  hdr_y;
  logic                                          hdr_sign;
  logic                                          hdr_valid;

  // Bucket head read
  logic                                          ha_pending;
  logic                                          ha_done;
  logic      [   HR_ADDR_W-1:0]                  ha;
  logic      [             1:0]                  hr_pipe;
  logic                                          head_now;
  logic                                          hd_valid;
  head_row_t                                     hd;
  head_row_t                                     old_head;
  logic                                          write_now;

  // Judge every head against its stream's regions. A frame that holds no region takes a
  // free one, any, once the done marker of the frame two before it is in the query order.
  // For frame f that is once next_marker has reached f - 1. Since next_marker never passes
  // a frame with a record in the pending queue, we test for a distance of 0 or 1, which
  // stays exact however far the dones lag.
  // The first record of frame n can commit after a record of frame n + 1, so regions are
  // not taken in frame order. Waiting for that marker keeps every query of frame n + 1
  // behind it, so the release that frees a region for frame n never waits for a query that
  // waits for frame n.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      judged <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        logic                   hit;
        logic [  MREGION_W-1:0] hit_region;
        logic                   free;
        logic [  MREGION_W-1:0] free_region;
        logic [FRAME_NUM_W-1:0] ahead;
        hit = 1'b0;
        hit_region = '0;
        free = 1'b0;
        free_region = '0;
        for (int r = MATCH_REGIONS - 1; r >= 0; r--) begin
          if ((regions[k][r].state == REGION_HELD)
              && (regions[k][r].frame_num == head[k].frame_num)) begin
            hit = 1'b1;
            hit_region = MREGION_W'(r);
          end
          if (regions[k][r].state == REGION_FREE) begin
            free = 1'b1;
            free_region = MREGION_W'(r);
          end
        end
        ahead = head[k].frame_num - next_marker[k];
        judged[k] <= head[k].valid && !pop[k];
        target_region[k] <= hit ? hit_region : free_region;
        target_slot[k] <= hit ? MSLOT_W'(regions[k][hit_region].count) : '0;
        target_addr[k] <= hit ? ER_ADDR_W'(32'(hit_region) * MATCH_PTS
            + 32'(regions[k][hit_region].count)) : ER_ADDR_W'(32'(free_region) * MATCH_PTS);
        if (head[k].discarded) begin
          action[k] <= INS_SKIP;
        end else if (hit) begin
          action[k] <= (32'(regions[k][hit_region].count) < MATCH_PTS) ? INS_STORE : INS_NOT_STORED;
        end else if (free && (ahead <= FRAME_NUM_W'(1))) begin
          action[k] <= INS_TAKE;
        end else begin
          action[k] <= INS_WAIT;
        end
      end
    end
  end

  // Pick in turn among the streams whose head can go now
  assign store_free = (32'(rd_count) >= PEND_WORDS - 1) && (!wr_busy || ha_done || hr_en);

  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      logic quick;
      logic store;
      quick = (action[k] == INS_SKIP) || (action[k] == INS_NOT_STORED);
      store = (action[k] == INS_STORE) || (action[k] == INS_TAKE);
      eligible[k] = judged[k] && (quick || (store && store_free && order_room[k]));
    end
    pick = '0;
    pick_stream = turn;
    for (int i = NUM_STREAMS - 1; i >= 0; i--) begin
      if (eligible[(int'(turn)+i)%NUM_STREAMS]) begin
        pick = '0;
        pick[(int'(turn)+i)%NUM_STREAMS] = 1'b1;
        pick_stream = STREAM_W'((int'(turn) + i) % NUM_STREAMS);
      end
    end
    pick_store = (pick != '0)
        && ((action[pick_stream] == INS_STORE) || (action[pick_stream] == INS_TAKE));
  end

  assign pop = pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn <= '0;
    end else if (pick != '0) begin
      turn <= STREAM_W'((32'(pick_stream) + 1) % NUM_STREAMS);
    end
  end

  // Slot reservation and records not stored
  always_comb begin
    rsv_valid  = pick_store;
    rsv_stream = pick_stream;
    rsv_region = target_region[pick_stream];
    rsv_take   = (action[pick_stream] == INS_TAKE);
    rsv_frame  = head[pick_stream].frame_num;
    rsv_epoch  = head[pick_stream].epoch;
    ns_valid   = (pick != '0) && (action[pick_stream] == INS_NOT_STORED);
    ns_stream  = pick_stream;
    ns_frame   = head[pick_stream].frame_num;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      not_stored[k] = pick[k] && (action[k] == INS_NOT_STORED);
    end
  end

  // Insert context, handed from the read side to the write side with the header
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_busy <= 1'b0;
      wr_busy <= 1'b0;
    end else begin
      if (pick_store) begin
        rd_busy <= 1'b1;
      end else if (hdr_now) begin
        rd_busy <= 1'b0;
      end
      if (hdr_now) begin
        wr_busy <= 1'b1;
      end else if (write_now) begin
        wr_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_store) begin
      rd_ctx.stream <= pick_stream;
      rd_ctx.region <= target_region[pick_stream];
      rd_ctx.slot <= target_slot[pick_stream];
      rd_place <= head[pick_stream].place;
      rd_ctx.ring_idx <= head[pick_stream].ring_idx;
      rd_ctx.frame_num <= head[pick_stream].frame_num;
      rd_ctx.bank <= head[pick_stream].epoch[0];
      rd_ctx.entry_addr <= target_addr[pick_stream];
    end
    if (hdr_now) begin
      wr_ctx <= rd_ctx;
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      query_pending[k] = 2'(rd_busy && (32'(rd_ctx.stream) == k))
          + 2'(wr_busy && (32'(wr_ctx.stream) == k));
    end
  end

  // Nine word reads, header first. The next insert may start with the last read of this
  // one once its head read has gone out, because its write then comes no later than the
  // next header, which is the first thing the next insert overwrites.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_count <= BEAT_W'(PEND_WORDS);
      rd_pipe_valid <= '0;
    end else begin
      if (pick_store) begin
        rd_count <= '0;
      end else if (32'(rd_count) < PEND_WORDS) begin
        rd_count <= rd_count + 1'b1;
      end
      rd_pipe_valid <= {rd_pipe_valid[0], pend_rd_en};
    end
  end

  always_ff @(posedge clk) begin
    rd_pipe_word <= {rd_pipe_word[0], rd_count};
  end

  always_comb begin
    pend_rd_en = (32'(rd_count) < PEND_WORDS);
    pend_rd_stream = rd_ctx.stream;
    pend_rd_place = rd_place;
    pend_rd_word = rd_count;
    arr_valid = rd_pipe_valid[1];
    arr_word = rd_pipe_word[1];
    hdr_now = arr_valid && (arr_word == '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_valid <= 1'b0;
      desc_done <= 1'b0;
    end else begin
      if (hdr_now) begin
        hdr_valid <= 1'b1;
        desc_done <= 1'b0;
      end else begin
        if (write_now) begin
          hdr_valid <= 1'b0;
        end
        if (arr_valid && (32'(arr_word) == PEND_WORDS - 1)) begin
          desc_done <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arr_valid) begin
      if (arr_word == '0) begin
        // Epoch and frame number of the header are in the queue's flops already
        /* verilator lint_off UNUSEDSIGNAL */
        kp_hdr_t word;
        /* verilator lint_on UNUSEDSIGNAL */
        word = kp_hdr_t'(pend_rd_data[$bits(kp_hdr_t)-1:0]);
        hdr_x <= word.x;
        hdr_y <= word.y;
        hdr_sign <= word.sign;
      end else begin
        words[arr_word-1'b1] <= pend_rd_data;
      end
    end
  end

  assign last_now   = arr_valid && (32'(arr_word) == PEND_WORDS - 1);
  assign desc_ready = desc_done || last_now;

  // Bucket of the keypoint, then the head read, which gives way to the compare engine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ha_pending <= 1'b0;
      ha_done <= 1'b0;
      hr_pipe <= '0;
      hd_valid <= 1'b0;
    end else begin
      if (hdr_now) begin
        ha_pending <= 1'b0;
        ha_done <= 1'b0;
        hd_valid <= 1'b0;
      end else begin
        if (hdr_valid && !ha_pending && !ha_done) begin
          ha_pending <= 1'b1;
        end else if (hr_en) begin
          ha_pending <= 1'b0;
          ha_done <= 1'b1;
        end
        if (head_now) begin
          hd_valid <= 1'b1;
        end
      end
      hr_pipe <= {hr_pipe[0], hr_en};
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_valid && !ha_pending && !ha_done) begin
      logic [MATCH_SHIFT_W-1:0] shift;
      shift = cfg[wr_ctx.stream][wr_ctx.bank].match_shift;
      ha <= {
        wr_ctx.region,
        BY_W'(hdr_y >> (COORD_FRAC_W + 32'(shift))),
        BX_W'(hdr_x >> (COORD_FRAC_W + 32'(shift)))
      };
    end
    if (head_now) begin
      hd <= hr_data[wr_ctx.stream];
    end
  end

  assign hr_en = wr_busy && ha_pending && !(eng_hr_en && (eng_hr_stream == wr_ctx.stream));
  assign hr_stream = wr_ctx.stream;
  assign hr_addr = ha;
  assign head_now = hr_pipe[1];

  // Entry and head write, with the last word and the head taken straight from the RAMs
  assign old_head = head_now ? hr_data[wr_ctx.stream] : hd;
  assign write_now = wr_busy && (hd_valid || head_now) && desc_ready;

  always_comb begin
    logic [DESC_WORDS-1:0][PEND_WORD_W-1:0] desc;
    desc = words;
    if (last_now) begin
      desc[DESC_WORDS-1] = pend_rd_data;
    end
    ew_data.link = old_head.h1;
    ew_data.desc = desc;
    ew_data.ring_idx = wr_ctx.ring_idx;
    ew_data.sign = hdr_sign;
    ew_data.y = hdr_y;
    ew_data.x = hdr_x;
    ew_addr = wr_ctx.entry_addr;
    hw_data.count = old_head.count + 1'b1;
    hw_data.h0 = wr_ctx.slot;
    hw_data.h1 = old_head.h0;
    hw_addr = ha;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      ew_en[k] = write_now && (32'(wr_ctx.stream) == k);
      hw_en[k] = write_now && (32'(wr_ctx.stream) == k);
    end
  end

  // Insert finished: the query goes into the order
  always_comb begin
    push_valid  = write_now;
    push_stream = wr_ctx.stream;
    push_region = wr_ctx.region;
    push_slot   = wr_ctx.slot;
  end

  // Records between their pop and their head write
  always_comb begin
    flight_valid  = {wr_busy, rd_busy};
    flight_stream = {wr_ctx.stream, rd_ctx.stream};
    flight_frame  = {wr_ctx.frame_num, rd_ctx.frame_num};
  end

endmodule
