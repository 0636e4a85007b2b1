// Capture of the record beats into the pending queue. Each record of a matching epoch
// takes a place of its stream's queue at beat 0 and writes nine 64-bit words into one
// RAM, the header and the components reduced to int8. Commits and discards mark the
// oldest unmarked place of the stream. The writer sends a record only while its stream
// has room, and its issue pulse reserves the place that its beat 0 then takes.
module bs_match_capture
  import bs_pkg::*;
  import bs_match_pkg::*;
#(
    parameter  int NUM_STREAMS = 4,
    localparam int PEND_ADDR_W = $clog2(NUM_STREAMS * PEND_DEPTH * PEND_WORDS)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input bs_cfg_t       [NUM_STREAMS-1:0][1:0] cfg,
          bs_mtap_if.dst                        tap,
    input logic          [MAX_STREAMS-1:0]      ended,

    // Pending heads towards the insert stage
    output pend_head_t [ NUM_STREAMS-1:0] head,
    input  logic       [ NUM_STREAMS-1:0] pop,
    input  logic       [ NUM_STREAMS-1:0] ins_not_stored,
    input  logic                          rd_en,
    input  logic       [    STREAM_W-1:0] rd_stream,
    input  logic       [PEND_PLACE_W-1:0] rd_place,
    input  logic       [      BEAT_W-1:0] rd_word,
    output logic       [ PEND_WORD_W-1:0] rd_data,

    // Commits, committed keypoints still queued and frame dones towards the frames module
    output logic [NUM_STREAMS-1:0]                                  commit_valid,
    output logic [NUM_STREAMS-1:0][FRAME_NUM_W-1:0]                 commit_frame,
    output logic [NUM_STREAMS-1:0][PEND_DEPTH-1:0]                  queued,
    output logic [NUM_STREAMS-1:0][PEND_DEPTH-1:0][FRAME_NUM_W-1:0] queued_frame,
    output logic [NUM_STREAMS-1:0]                                  done_evt,
    output logic [NUM_STREAMS-1:0][    FTAG_W-1:0]                  done_tag,

    output logic [NUM_STREAMS-1:0] match_busy,
    output logic [NUM_STREAMS-1:0] not_stored
);

  localparam int PTR_W = PEND_PLACE_W + 1;
  localparam int BUSY_W = 16;

  // Tap inputs, registered
  logic                                                              beat_valid;
  logic        [    STREAM_W-1:0]                                    beat_stream;
  logic        [     EPOCH_W-1:0]                                    beat_epoch;
  logic        [      BEAT_W-1:0]                                    beat_num;
  logic        [  AXI_DATA_W-1:0]                                    beat_data;
  logic        [ NUM_STREAMS-1:0]                                    issue_in;
  logic        [ NUM_STREAMS-1:0]                                    commit_in;
  logic        [ NUM_STREAMS-1:0][  RING_IDX_W-1:0]                  commit_idx_in;
  logic        [ NUM_STREAMS-1:0]                                    discard_in;
  logic        [ NUM_STREAMS-1:0]                                    ended_in;

  // Queue state
  logic        [ NUM_STREAMS-1:0][       PTR_W-1:0]                  rd_ptr;
  logic        [ NUM_STREAMS-1:0][       PTR_W-1:0]                  mark_ptr;
  logic        [ NUM_STREAMS-1:0][       PTR_W-1:0]                  wr_ptr;
  logic        [ NUM_STREAMS-1:0][       PTR_W-1:0]                  rd_next;
  logic        [ NUM_STREAMS-1:0][       PTR_W-1:0]                  mark_next;
  logic        [ NUM_STREAMS-1:0][       PTR_W-1:0]                  wr_next;
  logic        [ NUM_STREAMS-1:0][  PEND_DEPTH-1:0][FRAME_NUM_W-1:0] place_frame;
  logic        [ NUM_STREAMS-1:0][  PEND_DEPTH-1:0][    EPOCH_W-1:0] place_epoch;
  logic        [ NUM_STREAMS-1:0][  PEND_DEPTH-1:0][ RING_IDX_W-1:0] place_idx;
  logic        [ NUM_STREAMS-1:0][  PEND_DEPTH-1:0]                  place_discarded;
  logic        [ NUM_STREAMS-1:0][      BUSY_W-1:0]                  busy_count;

  // Places taken or reserved, and room for one more record
  logic        [ NUM_STREAMS-1:0][       PTR_W-1:0]                  places;
  logic        [ NUM_STREAMS-1:0][       PTR_W-1:0]                  places_next;
  logic        [ NUM_STREAMS-1:0]                                    room;

  // Record in progress
  logic                                                              rec_active;
  logic        [    STREAM_W-1:0]                                    rec_stream;
  logic        [PEND_PLACE_W-1:0]                                    rec_place;

  // Beat 0 decision
  logic                                                              first_beat;
  logic                                                              enabled;
  logic                                                              take_place;

  // Marks
  logic        [ NUM_STREAMS-1:0]                                    end_valid;
  logic        [ NUM_STREAMS-1:0][PEND_PLACE_W-1:0]                  end_place;
  logic        [ NUM_STREAMS-1:0]                                    commit_evt;

  // RAM ports
  logic                                                              wr_en;
  logic        [ PEND_ADDR_W-1:0]                                    wr_addr;
  logic        [ PEND_WORD_W-1:0]                                    wr_data;
  logic        [ PEND_ADDR_W-1:0]                                    rd_addr;
  logic        [    STREAM_W-1:0]                                    wr_stream;
  logic        [PEND_PLACE_W-1:0]                                    wr_place;
  kp_hdr_t                                                           kp_hdr;
  // The header's scale, angle, response and sigma are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  bs_rec_hdr_t                                                       rec_hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  // Builds with fewer streams than the interfaces carry leave the upper lanes open
  logic                                                              lanes_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign lanes_unused = ^{
    tap.issue, tap.commit, tap.commit_idx, tap.discard, tap.done, tap.done_tag, ended
  };

  function automatic logic [MATCH_DESC_W-1:0] reduce(input logic [DESC_OUT_W-1:0] value);
    logic signed [DESC_OUT_W:0] rounded;
    rounded = ($signed({value[DESC_OUT_W-1], value}) + 17'sd64) >>> MATCH_DESC_SHIFT;
    if (rounded > 17'sd127) begin
      return 8'h7F;
    end else if (rounded < -17'sd128) begin
      return 8'h80;
    end
    return rounded[MATCH_DESC_W-1:0];
  endfunction

  function automatic logic [PEND_ADDR_W-1:0] word_addr(input logic [STREAM_W-1:0] stream,
                                                       input logic [PEND_PLACE_W-1:0] place,
                                                       input logic [BEAT_W-1:0] word);
    logic [PEND_ADDR_W-1:0] slot;
    slot = PEND_ADDR_W'({stream, place});
    return (slot << 3) + slot + PEND_ADDR_W'(word);
  endfunction

  // Tap registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      issue_in   <= '0;
      commit_in  <= '0;
      discard_in <= '0;
      done_evt   <= '0;
      ended_in   <= '0;
    end else begin
      beat_valid <= tap.beat_valid;
      issue_in   <= tap.issue[NUM_STREAMS-1:0];
      commit_in  <= tap.commit[NUM_STREAMS-1:0];
      discard_in <= tap.discard[NUM_STREAMS-1:0];
      done_evt   <= tap.done[NUM_STREAMS-1:0];
      ended_in   <= ended[NUM_STREAMS-1:0];
    end
  end

  always_ff @(posedge clk) begin
    beat_stream   <= tap.beat_stream;
    beat_epoch    <= tap.beat_epoch;
    beat_num      <= tap.beat;
    beat_data     <= tap.beat_data;
    commit_idx_in <= tap.commit_idx[NUM_STREAMS-1:0];
    done_tag      <= tap.done_tag[NUM_STREAMS-1:0];
  end

  // Beat 0 of a matching record takes the place that its issue reserved
  always_comb begin
    first_beat = beat_valid && (beat_num == '0);
    enabled    = cfg[beat_stream][beat_epoch[0]].match_enable;
    take_place = first_beat && enabled;
  end

  // Places per stream: an issue reserves one, a beat 0 without matching gives it back and
  // a pop frees a taken one. Room is registered from the next count, so an issue pulse on
  // the tap in cycle i counts from cycle i + 2, a cycle before the writer may next pick
  // the stream.
  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      logic returned;
      returned = first_beat && !enabled && (32'(beat_stream) == k);
      places_next[k] = places[k] + PTR_W'(issue_in[k]) - PTR_W'(returned) - PTR_W'(pop[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      places <= '0;
      room   <= '0;
    end else begin
      places <= places_next;
      for (int k = 0; k < NUM_STREAMS; k++) begin
        room[k] <= (32'(places_next[k]) < PEND_DEPTH);
      end
    end
  end

  assign tap.room = MAX_STREAMS'(room);

  // Commit and discard marks
  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      end_valid[k]  = (commit_in[k] || discard_in[k]) && (mark_ptr[k] != wr_ptr[k]);
      end_place[k]  = mark_ptr[k][PEND_PLACE_W-1:0];
      commit_evt[k] = commit_in[k] && (mark_ptr[k] != wr_ptr[k]);
    end
  end

  // Pointer updates
  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      rd_next[k]   = rd_ptr[k] + PTR_W'(pop[k]);
      mark_next[k] = mark_ptr[k] + PTR_W'(end_valid[k]);
      wr_next[k]   = wr_ptr[k] + PTR_W'(take_place && (32'(beat_stream) == k));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr     <= '0;
      mark_ptr   <= '0;
      wr_ptr     <= '0;
      rec_active <= 1'b0;
    end else begin
      rd_ptr   <= rd_next;
      mark_ptr <= mark_next;
      wr_ptr   <= wr_next;
      if (first_beat) begin
        rec_active <= take_place;
      end else if (beat_valid && (32'(beat_num) == REC_BEATS - 1)) begin
        rec_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_place) begin
      rec_stream <= beat_stream;
      rec_place <= wr_ptr[beat_stream][PEND_PLACE_W-1:0];
      place_frame[beat_stream][wr_ptr[beat_stream][PEND_PLACE_W-1:0]] <= rec_hdr.frame_num;
      place_epoch[beat_stream][wr_ptr[beat_stream][PEND_PLACE_W-1:0]] <= beat_epoch;
      place_discarded[beat_stream][wr_ptr[beat_stream][PEND_PLACE_W-1:0]] <= 1'b0;
    end
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (end_valid[k]) begin
        place_idx[k][end_place[k]] <= commit_idx_in[k];
        place_discarded[k][end_place[k]] <= discard_in[k];
      end
    end
  end

  // Committed places until their pop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (pop[k]) begin
          queued[k][rd_ptr[k][PEND_PLACE_W-1:0]] <= 1'b0;
        end
        if (commit_evt[k]) begin
          queued[k][end_place[k]] <= 1'b1;
        end
      end
    end
  end

  assign queued_frame = place_frame;

  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      commit_valid[k] = commit_evt[k];
      commit_frame[k] = place_frame[k][end_place[k]];
    end
  end

  // Head towards the insert stage, with the marks of this cycle. A head that leaves now
  // shows as invalid for a cycle, so that the pop does not feed the place multiplexers.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        head[k].valid <= 1'b0;
      end
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        logic [PEND_PLACE_W-1:0] place;
        logic                    ends_now;
        place = rd_ptr[k][PEND_PLACE_W-1:0];
        ends_now = end_valid[k] && (end_place[k] == place);
        head[k].valid <= (rd_ptr[k] != mark_next[k]) && !pop[k];
        head[k].place <= place;
        head[k].frame_num <= place_frame[k][place];
        head[k].epoch <= place_epoch[k][place];
        head[k].discarded <= ends_now ? discard_in[k] : place_discarded[k][place];
        head[k].ring_idx <= ends_now ? commit_idx_in[k] : place_idx[k][place];
      end
    end
  end


  // Words into the RAM
  always_comb begin
    rec_hdr = bs_rec_hdr_t'(beat_data);
    kp_hdr = '0;
    kp_hdr.epoch = beat_epoch;
    kp_hdr.frame_num = rec_hdr.frame_num;
    kp_hdr.sign = rec_hdr.flags[FLAG_LAP];
    kp_hdr.y = rec_hdr.y;
    kp_hdr.x = rec_hdr.x;
    wr_en = take_place || (beat_valid && !first_beat && rec_active);
    wr_stream = take_place ? beat_stream : rec_stream;
    wr_place = take_place ? wr_ptr[beat_stream][PEND_PLACE_W-1:0] : rec_place;
    wr_addr = word_addr(wr_stream, wr_place, beat_num);
    if (first_beat) begin
      wr_data = PEND_WORD_W'(kp_hdr);
    end else begin
      for (int j = 0; j < PEND_WORD_W / MATCH_DESC_W; j++) begin
        wr_data[j*MATCH_DESC_W+:MATCH_DESC_W] = reduce(beat_data[j*DESC_OUT_W+:DESC_OUT_W]);
      end
    end
  end

  assign rd_addr = word_addr(rd_stream, rd_place, rd_word);

  bs_ram_1r1w #(
      .DEPTH (NUM_STREAMS * PEND_DEPTH * PEND_WORDS),
      .WIDTH (PEND_WORD_W),
      .RD_LAT(2)
  ) u_pend_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Records held and not yet ended
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_count <= '0;
      match_busy <= '0;
      not_stored <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        logic              taken;
        logic [BUSY_W-1:0] count;
        taken = take_place && (32'(beat_stream) == k);
        count = busy_count[k] + BUSY_W'(taken) - BUSY_W'(discard_in[k] && end_valid[k])
            - BUSY_W'(ins_not_stored[k]) - BUSY_W'(ended_in[k]);
        busy_count[k] <= count;
        match_busy[k] <= (count != '0);
        not_stored[k] <= ins_not_stored[k];
      end
    end
  end

endmodule
