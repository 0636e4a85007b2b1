// Query order of every stream in one RAM, with a prefetched head per stream. A query at
// the head is ready once the done of its previous frame has been taken, and a done
// marker once the compare engine holds no query. A query has a previous frame only in a
// current region of its own epoch. Ready heads are judged a cycle ahead and taken in
// round robin: a query goes to the engine, a marker releases the older regions of its
// stream and arms MATCH_DONE.
module bs_match_order
  import bs_pkg::*;
  import bs_match_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int MATCH_PTS = 2560,
    localparam int QDEPTH = order_depth(MATCH_PTS)
) (
    input logic clk,
    input logic rst_n,
    input logic halt,

    // Queries from the insert stage, markers from the frames module
    input  logic                        push_valid,
    input  logic [   STREAM_W-1:0]      push_stream,
    input  logic [  MREGION_W-1:0]      push_region,
    input  logic [    MSLOT_W-1:0]      push_slot,
    output logic [NUM_STREAMS-1:0]      order_room,
    input  logic [NUM_STREAMS-1:0][1:0] query_pending,
    input  logic                        marker_valid,
    input  logic [   STREAM_W-1:0]      marker_stream,
    input  logic [FRAME_NUM_W-1:0]      marker_frame,
    output logic                        marker_ack,

    // Regions and dones
    input  region_t [NUM_STREAMS-1:0][MATCH_REGIONS-1:0] regions,
    input  logic    [NUM_STREAMS-1:0][  FRAME_NUM_W-1:0] next_done,
    output logic                                         release_valid,
    output logic    [   STREAM_W-1:0]                    release_stream,
    output logic    [FRAME_NUM_W-1:0]                    release_frame,

    // Compare engine
    output logic                     q_valid,
    input  logic                     q_ready,
    output query_t                   q,
    input  logic                     walking,
    input  logic   [MAX_STREAMS-1:0] ended,
    output logic   [NUM_STREAMS-1:0] match_done
);

  localparam int COUNT_W = $clog2(QDEPTH + 1);
  localparam int RAM_ADDR_W = $clog2(NUM_STREAMS * QDEPTH);
  localparam int ELEM_W = $bits(order_elem_t);
  localparam int INFLIGHT_W = 8;

  // RAM and pointers
  logic                                          wr_en;
  logic        [   STREAM_W-1:0]                 wr_stream;
  logic        [ RAM_ADDR_W-1:0]                 wr_addr;
  order_elem_t                                   wr_elem;
  logic                                          rd_en;
  logic        [ RAM_ADDR_W-1:0]                 rd_addr;
  logic        [     ELEM_W-1:0]                 rd_data;
  logic        [NUM_STREAMS-1:0][RAM_ADDR_W-1:0] wr_ptr;
  logic        [NUM_STREAMS-1:0][RAM_ADDR_W-1:0] rd_ptr;
  logic        [NUM_STREAMS-1:0][   COUNT_W-1:0] ram_count;
  logic        [NUM_STREAMS-1:0]                 written;

  // Head prefetch
  logic        [NUM_STREAMS-1:0]                 need;
  logic        [NUM_STREAMS-1:0]                 fetching;
  logic        [   STREAM_W-1:0]                 fetch_stream;
  logic        [   STREAM_W-1:0]                 fetch_turn;
  logic        [            1:0]                 fetch_pipe;
  logic        [            1:0][  STREAM_W-1:0] fetch_pipe_stream;
  logic        [NUM_STREAMS-1:0]                 head_valid;
  order_elem_t [NUM_STREAMS-1:0]                 head_elem;

  // Readiness and pick
  logic        [NUM_STREAMS-1:0]                 ready;
  logic        [NUM_STREAMS-1:0]                 ready_marker;
  query_t      [NUM_STREAMS-1:0]                 ready_query;
  logic        [NUM_STREAMS-1:0]                 candidate;
  logic        [NUM_STREAMS-1:0]                 take;
  logic        [   STREAM_W-1:0]                 take_stream;
  logic        [   STREAM_W-1:0]                 turn;
  logic                                          marker_ok;
  logic                                          query_ok;
  logic                                          q_valid_r;
  logic                                          started;
  logic                                          started_q;

  // MATCH_DONE
  logic        [NUM_STREAMS-1:0]                 ended_q;
  logic        [NUM_STREAMS-1:0][INFLIGHT_W-1:0] inflight;
  logic        [NUM_STREAMS-1:0][INFLIGHT_W-1:0] remaining;
  logic        [NUM_STREAMS-1:0]                 armed;

  /* verilator lint_off UNUSEDSIGNAL */
  // Builds with fewer streams than the interface carries leave the upper lanes open
  logic                                          lanes_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign lanes_unused = ^ended;

  // Pointers are RAM addresses, each stream's running through its own block of places
  function automatic logic [RAM_ADDR_W-1:0] block_base(input int stream);
    return RAM_ADDR_W'(stream * QDEPTH);
  endfunction

  function automatic logic [RAM_ADDR_W-1:0] ptr_step(input int stream,
                                                     input logic [RAM_ADDR_W-1:0] ptr);
    return (32'(ptr) == stream * QDEPTH + QDEPTH - 1) ? block_base(stream) : ptr + 1'b1;
  endfunction

  // Pushes: the insert stage first, and a marker leaves a place for every query that the
  // insert stage has under way
  always_comb begin
    marker_ack = marker_valid && !push_valid
        && (32'(ram_count[marker_stream]) + 32'(query_pending[marker_stream]) < QDEPTH);
    wr_en = push_valid || marker_ack;
    wr_elem.marker = !push_valid;
    wr_elem.data = push_valid ? ORDER_DATA_W'({push_region, push_slot}) : marker_frame;
    wr_stream = push_valid ? push_stream : marker_stream;
    wr_addr = wr_ptr[wr_stream];
    for (int k = 0; k < NUM_STREAMS; k++) begin
      written[k] = (push_valid && (32'(push_stream) == k))
          || (marker_ack && (32'(marker_stream) == k));
    end
  end

  bs_ram_1r1w_late #(
      .DEPTH (NUM_STREAMS * QDEPTH),
      .WIDTH (ELEM_W),
      .RD_LAT(2)
  ) u_order_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_elem),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Head prefetch, one read per cycle, streams in turn
  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      need[k] = !head_valid[k] && !fetching[k] && (ram_count[k] != '0);
    end
    rd_en = 1'b0;
    fetch_stream = fetch_turn;
    for (int i = NUM_STREAMS - 1; i >= 0; i--) begin
      if (need[(int'(fetch_turn)+i)%NUM_STREAMS]) begin
        rd_en = 1'b1;
        fetch_stream = STREAM_W'((int'(fetch_turn) + i) % NUM_STREAMS);
      end
    end
    rd_addr = rd_ptr[fetch_stream];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        wr_ptr[k] <= block_base(k);
        rd_ptr[k] <= block_base(k);
      end
      ram_count  <= '0;
      fetching   <= '0;
      fetch_turn <= '0;
      fetch_pipe <= '0;
      head_valid <= '0;
      order_room <= '0;
    end else begin
      fetch_pipe <= {fetch_pipe[0], rd_en};
      if (rd_en) begin
        fetch_turn <= STREAM_W'((32'(fetch_stream) + 1) % NUM_STREAMS);
      end
      for (int k = 0; k < NUM_STREAMS; k++) begin
        logic               fetch;
        logic               arrive;
        logic [COUNT_W-1:0] count;
        fetch  = rd_en && (32'(fetch_stream) == k);
        arrive = fetch_pipe[1] && (32'(fetch_pipe_stream[1]) == k);
        if (written[k]) begin
          wr_ptr[k] <= ptr_step(k, wr_ptr[k]);
        end
        if (fetch) begin
          rd_ptr[k]   <= ptr_step(k, rd_ptr[k]);
          fetching[k] <= 1'b1;
        end else if (arrive) begin
          fetching[k] <= 1'b0;
        end
        count = ram_count[k] + COUNT_W'(written[k]) - COUNT_W'(fetch);
        ram_count[k]  <= count;
        order_room[k] <= (32'(count) + MARKER_RESERVE + 2 <= QDEPTH);
        if (arrive) begin
          head_valid[k] <= 1'b1;
        end else if (take[k]) begin
          head_valid[k] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    fetch_pipe_stream <= {fetch_pipe_stream[0], fetch_stream};
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (fetch_pipe[1] && (32'(fetch_pipe_stream[1]) == k)) begin
        head_elem[k] <= order_elem_t'(rd_data);
      end
    end
  end

  // Readiness of every head, a cycle ahead of the pick
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        logic [  MREGION_W-1:0] region;
        logic [    MSLOT_W-1:0] slot;
        logic [FRAME_NUM_W-1:0] frame;
        logic [FRAME_NUM_W-1:0] prev_frame;
        logic [    EPOCH_W-1:0] epoch;
        logic                   prev_found;
        logic [  MREGION_W-1:0] prev_region;
        {region, slot} = head_elem[k].data[MREGION_W+MSLOT_W-1:0];
        frame = regions[k][region].frame_num;
        epoch = regions[k][region].epoch;
        prev_frame = frame - 1'b1;
        prev_found = 1'b0;
        prev_region = '0;
        for (int r = 0; r < MATCH_REGIONS; r++) begin
          logic prev_held;
          prev_held = (regions[k][r].state == REGION_HELD) && (regions[k][r].frame_num == prev_frame)
              && (regions[k][r].epoch == epoch);
          if (prev_held && regions[k][r].current) begin
            prev_found  = 1'b1;
            prev_region = MREGION_W'(r);
          end
        end
        ready[k] <= head_valid[k] && !take[k] && (head_elem[k].marker || !frame_older(
            next_done[k], frame
        ));
        ready_marker[k] <= head_elem[k].marker;
        ready_query[k].stream <= STREAM_W'(k);
        ready_query[k].epoch <= epoch;
        ready_query[k].frame_num <= frame;
        ready_query[k].q_region <= region;
        ready_query[k].q_slot <= slot;
        ready_query[k].prev_valid <= prev_found;
        ready_query[k].p_region <= prev_region;
        ready_query[k].prev_cut <= prev_found && regions[k][prev_region].cut;
      end
    end
  end

  // Pick: a query needs the engine's input free and no halt, a marker an empty engine
  assign started   = q_valid && q_ready;
  assign marker_ok = !q_valid_r && !walking && !started_q;
  assign query_ok  = !q_valid_r && !halt;

  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      candidate[k] = ready[k] && (ready_marker[k] ? marker_ok : query_ok);
    end
    take = '0;
    take_stream = turn;
    for (int i = NUM_STREAMS - 1; i >= 0; i--) begin
      if (candidate[(int'(turn)+i)%NUM_STREAMS]) begin
        take = '0;
        take[(int'(turn)+i)%NUM_STREAMS] = 1'b1;
        take_stream = STREAM_W'((int'(turn) + i) % NUM_STREAMS);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn          <= '0;
      q_valid_r     <= 1'b0;
      release_valid <= 1'b0;
      started_q     <= 1'b0;
    end else begin
      started_q <= started;
      if (take != '0) begin
        turn <= STREAM_W'((32'(take_stream) + 1) % NUM_STREAMS);
      end
      if (take != '0 && !ready_marker[int'(take_stream)]) begin
        q_valid_r <= 1'b1;
      end else if (started) begin
        q_valid_r <= 1'b0;
      end
      release_valid <= (take != '0) && ready_marker[int'(take_stream)];
    end
  end

  always_ff @(posedge clk) begin
    if (take != '0) begin
      if (ready_marker[int'(take_stream)]) begin
        release_stream <= take_stream;
        release_frame  <= head_elem[take_stream].data;
      end else begin
        q <= ready_query[take_stream];
      end
    end
  end

  assign q_valid = q_valid_r && !halt;

  // MATCH_DONE: the entries of every query started before the newest marker have ended
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ended_q    <= '0;
      inflight   <= '0;
      remaining  <= '0;
      armed      <= '0;
      match_done <= '0;
    end else begin
      ended_q <= ended[NUM_STREAMS-1:0];
      for (int k = 0; k < NUM_STREAMS; k++) begin
        logic start_k;
        logic marker_k;
        start_k  = started && (32'(q.stream) == k);
        marker_k = take[k] && ready_marker[k];
        inflight[k]   <= inflight[k] + INFLIGHT_W'(start_k) - INFLIGHT_W'(ended_q[k]);
        match_done[k] <= 1'b0;
        if (marker_k) begin
          armed[k] <= 1'b1;
          remaining[k] <= inflight[k] - INFLIGHT_W'(ended_q[k]);
        end else if (armed[k]) begin
          if (remaining[k] == '0) begin
            armed[k] <= 1'b0;
            match_done[k] <= 1'b1;
          end else begin
            remaining[k] <= remaining[k] - INFLIGHT_W'(ended_q[k]);
          end
        end
      end
    end
  end

endmodule
