// Previous-frame matcher. Records are captured from the writer's W channel into a pending
// queue, inserted into per-stream frame regions with a bucket index once committed, and
// answered in commit order by the compare engine. Each stream has its own entry and head
// RAM. The engine alone reads the entry RAMs and wins the head RAM read port over the
// insert stage, and insert writes win the head RAM write port over head clearing.
module bs_match
  import bs_pkg::*;
  import bs_match_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int MAX_WIDTH   = 1280,
    parameter int MAX_HEIGHT  = 800,
    parameter int MATCH_PTS   = 2560
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  bs_cfg_t         [NUM_STREAMS-1:0][        1:0] cfg,
    input  logic            [NUM_STREAMS-1:0][EPOCH_W-1:0] out_epoch,
    input  logic                                           halt,
    output logic                                           idle,
           bs_mtap_if.dst                                  tap,
           bs_mentry_if.src                                entry,
    output logic            [NUM_STREAMS-1:0]              match_busy,
    output logic            [NUM_STREAMS-1:0]              not_stored,
    output logic            [NUM_STREAMS-1:0]              match_done
);

  localparam int BX_W = bucket_x_w(MAX_WIDTH);
  localparam int BY_W = bucket_y_w(MAX_HEIGHT);
  localparam int ER_ADDR_W = $clog2(MATCH_REGIONS * MATCH_PTS);
  localparam int HR_ADDR_W = MREGION_W + BY_W + BX_W;
  localparam int ER_DEPTH = MATCH_REGIONS * MATCH_PTS;
  localparam int HR_DEPTH = MATCH_REGIONS << (BY_W + BX_W);

  // Capture and pending queue
  pend_head_t [ NUM_STREAMS-1:0]                                     pend_head;
  logic       [ NUM_STREAMS-1:0]                                     pop;
  logic       [ NUM_STREAMS-1:0]                                     ins_not_stored;
  logic                                                              pend_rd_en;
  logic       [    STREAM_W-1:0]                                     pend_rd_stream;
  logic       [PEND_PLACE_W-1:0]                                     pend_rd_place;
  logic       [      BEAT_W-1:0]                                     pend_rd_word;
  logic       [ PEND_WORD_W-1:0]                                     pend_rd_data;
  logic       [ NUM_STREAMS-1:0]                                     done_evt;
  logic       [ NUM_STREAMS-1:0][       FTAG_W-1:0]                  done_tag;

  // Commits, and committed keypoints not yet inserted, in the queue and in the insert stage
  logic       [ NUM_STREAMS-1:0]                                     commit_valid;
  logic       [ NUM_STREAMS-1:0][  FRAME_NUM_W-1:0]                  commit_frame;
  logic       [ NUM_STREAMS-1:0][   PEND_DEPTH-1:0]                  queued;
  logic       [ NUM_STREAMS-1:0][   PEND_DEPTH-1:0][FRAME_NUM_W-1:0] queued_frame;
  logic       [             1:0]                                     flight_valid;
  logic       [             1:0][     STREAM_W-1:0]                  flight_stream;
  logic       [             1:0][  FRAME_NUM_W-1:0]                  flight_frame;

  // Regions and frame dones
  region_t    [ NUM_STREAMS-1:0][MATCH_REGIONS-1:0]                  regions;
  logic       [ NUM_STREAMS-1:0][  FRAME_NUM_W-1:0]                  next_done;
  logic       [ NUM_STREAMS-1:0][  FRAME_NUM_W-1:0]                  next_marker;
  logic       [ NUM_STREAMS-1:0]                                     clr_en;
  logic       [ NUM_STREAMS-1:0][    HR_ADDR_W-1:0]                  clr_addr;
  logic                                                              marker_valid;
  logic       [    STREAM_W-1:0]                                     marker_stream;
  logic       [ FRAME_NUM_W-1:0]                                     marker_frame;
  logic                                                              marker_ack;
  logic                                                              release_valid;
  logic       [    STREAM_W-1:0]                                     release_stream;
  logic       [ FRAME_NUM_W-1:0]                                     release_frame;

  // Insert stage
  logic                                                              rsv_valid;
  logic       [    STREAM_W-1:0]                                     rsv_stream;
  logic       [   MREGION_W-1:0]                                     rsv_region;
  logic                                                              rsv_take;
  logic       [ FRAME_NUM_W-1:0]                                     rsv_frame;
  logic       [     EPOCH_W-1:0]                                     rsv_epoch;
  logic                                                              ns_valid;
  logic       [    STREAM_W-1:0]                                     ns_stream;
  logic       [ FRAME_NUM_W-1:0]                                     ns_frame;
  logic       [ NUM_STREAMS-1:0]                                     order_room;
  logic       [ NUM_STREAMS-1:0][              1:0]                  query_pending;
  logic                                                              push_valid;
  logic       [    STREAM_W-1:0]                                     push_stream;
  logic       [   MREGION_W-1:0]                                     push_region;
  logic       [     MSLOT_W-1:0]                                     push_slot;
  logic                                                              ins_hr_en;
  logic       [    STREAM_W-1:0]                                     ins_hr_stream;
  logic       [   HR_ADDR_W-1:0]                                     ins_hr_addr;
  logic       [ NUM_STREAMS-1:0]                                     ins_hw_en;
  logic       [   HR_ADDR_W-1:0]                                     ins_hw_addr;
  head_row_t                                                         ins_hw_data;
  logic       [ NUM_STREAMS-1:0]                                     ins_ew_en;
  logic       [   ER_ADDR_W-1:0]                                     ins_ew_addr;
  entry_row_t                                                        ins_ew_data;

  // Compare engine
  logic                                                              q_valid;
  logic                                                              q_ready;
  query_t                                                            q;
  logic                                                              er_en;
  logic       [    STREAM_W-1:0]                                     er_stream;
  logic       [   ER_ADDR_W-1:0]                                     er_addr;
  entry_row_t                                                        er_data;
  logic                                                              hr_en;
  logic       [    STREAM_W-1:0]                                     hr_stream;
  logic       [   HR_ADDR_W-1:0]                                     hr_addr;
  head_row_t                                                         hr_data;
  logic                                                              walking;
  logic                                                              engine_idle;
  logic                                                              running;

  // Table RAM ports
  entry_row_t [ NUM_STREAMS-1:0]                                     entry_rd_data;
  head_row_t  [ NUM_STREAMS-1:0]                                     head_rd_data;
  logic       [             1:0][     STREAM_W-1:0]                  er_stream_pipe;
  logic       [             1:0][     STREAM_W-1:0]                  hr_stream_pipe;

  bs_match_capture #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_capture (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .tap           (tap),
      .ended         (entry.ended),
      .head          (pend_head),
      .pop           (pop),
      .ins_not_stored(ins_not_stored),
      .rd_en         (pend_rd_en),
      .rd_stream     (pend_rd_stream),
      .rd_place      (pend_rd_place),
      .rd_word       (pend_rd_word),
      .rd_data       (pend_rd_data),
      .commit_valid  (commit_valid),
      .commit_frame  (commit_frame),
      .queued        (queued),
      .queued_frame  (queued_frame),
      .done_evt      (done_evt),
      .done_tag      (done_tag),
      .match_busy    (match_busy),
      .not_stored    (not_stored)
  );

  bs_match_frames #(
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_WIDTH  (MAX_WIDTH),
      .MAX_HEIGHT (MAX_HEIGHT)
  ) u_frames (
      .clk           (clk),
      .rst_n         (rst_n),
      .out_epoch     (out_epoch),
      .commit_valid  (commit_valid),
      .commit_frame  (commit_frame),
      .queued        (queued),
      .queued_frame  (queued_frame),
      .done_evt      (done_evt),
      .done_tag      (done_tag),
      .rsv_valid     (rsv_valid),
      .rsv_stream    (rsv_stream),
      .rsv_region    (rsv_region),
      .rsv_take      (rsv_take),
      .rsv_frame     (rsv_frame),
      .rsv_epoch     (rsv_epoch),
      .ns_valid      (ns_valid),
      .ns_stream     (ns_stream),
      .ns_frame      (ns_frame),
      .flight_valid  (flight_valid),
      .flight_stream (flight_stream),
      .flight_frame  (flight_frame),
      .ins_head_write(ins_hw_en),
      .release_valid (release_valid),
      .release_stream(release_stream),
      .release_frame (release_frame),
      .marker_valid  (marker_valid),
      .marker_stream (marker_stream),
      .marker_frame  (marker_frame),
      .marker_ack    (marker_ack),
      .regions       (regions),
      .next_done     (next_done),
      .next_marker   (next_marker),
      .clr_en        (clr_en),
      .clr_addr      (clr_addr)
  );

  bs_match_insert #(
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_WIDTH  (MAX_WIDTH),
      .MAX_HEIGHT (MAX_HEIGHT),
      .MATCH_PTS  (MATCH_PTS)
  ) u_insert (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .head          (pend_head),
      .pop           (pop),
      .not_stored    (ins_not_stored),
      .pend_rd_en    (pend_rd_en),
      .pend_rd_stream(pend_rd_stream),
      .pend_rd_place (pend_rd_place),
      .pend_rd_word  (pend_rd_word),
      .pend_rd_data  (pend_rd_data),
      .regions       (regions),
      .next_marker   (next_marker),
      .rsv_valid     (rsv_valid),
      .rsv_stream    (rsv_stream),
      .rsv_region    (rsv_region),
      .rsv_take      (rsv_take),
      .rsv_frame     (rsv_frame),
      .rsv_epoch     (rsv_epoch),
      .ns_valid      (ns_valid),
      .ns_stream     (ns_stream),
      .ns_frame      (ns_frame),
      .flight_valid  (flight_valid),
      .flight_stream (flight_stream),
      .flight_frame  (flight_frame),
      .order_room    (order_room),
      .query_pending (query_pending),
      .push_valid    (push_valid),
      .push_stream   (push_stream),
      .push_region   (push_region),
      .push_slot     (push_slot),
      .eng_hr_en     (hr_en),
      .eng_hr_stream (hr_stream),
      .hr_en         (ins_hr_en),
      .hr_stream     (ins_hr_stream),
      .hr_addr       (ins_hr_addr),
      .hr_data       (head_rd_data),
      .hw_en         (ins_hw_en),
      .hw_addr       (ins_hw_addr),
      .hw_data       (ins_hw_data),
      .ew_en         (ins_ew_en),
      .ew_addr       (ins_ew_addr),
      .ew_data       (ins_ew_data)
  );

  bs_match_order #(
      .NUM_STREAMS(NUM_STREAMS),
      .MATCH_PTS  (MATCH_PTS)
  ) u_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .halt          (halt),
      .push_valid    (push_valid),
      .push_stream   (push_stream),
      .push_region   (push_region),
      .push_slot     (push_slot),
      .order_room    (order_room),
      .query_pending (query_pending),
      .marker_valid  (marker_valid),
      .marker_stream (marker_stream),
      .marker_frame  (marker_frame),
      .marker_ack    (marker_ack),
      .regions       (regions),
      .next_done     (next_done),
      .release_valid (release_valid),
      .release_stream(release_stream),
      .release_frame (release_frame),
      .q_valid       (q_valid),
      .q_ready       (q_ready),
      .q             (q),
      .walking       (walking),
      .ended         (entry.ended),
      .match_done    (match_done)
  );

  bs_match_engine #(
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_WIDTH  (MAX_WIDTH),
      .MAX_HEIGHT (MAX_HEIGHT),
      .MATCH_PTS  (MATCH_PTS)
  ) u_engine (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .q_valid  (q_valid),
      .q_ready  (q_ready),
      .q        (q),
      .er_en    (er_en),
      .er_stream(er_stream),
      .er_addr  (er_addr),
      .er_data  (er_data),
      .hr_en    (hr_en),
      .hr_stream(hr_stream),
      .hr_addr  (hr_addr),
      .hr_data  (hr_data),
      .entry    (entry),
      .walking  (walking),
      .idle     (engine_idle)
  );

  // Table RAMs of every stream
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_table
    logic eng_head_rd;

    assign eng_head_rd = hr_en && (32'(hr_stream) == k);

    bs_ram_1r1w_late #(
        .DEPTH (ER_DEPTH),
        .WIDTH ($bits(entry_row_t)),
        .RD_LAT(2)
    ) u_entry_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (ins_ew_en[k]),
        .wr_addr(ins_ew_addr),
        .wr_data(ins_ew_data),
        .rd_en  (er_en && (32'(er_stream) == k)),
        .rd_addr(er_addr),
        .rd_data(entry_rd_data[k])
    );

    bs_ram_1r1w_late #(
        .DEPTH (HR_DEPTH),
        .WIDTH ($bits(head_row_t)),
        .RD_LAT(2)
    ) u_head_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (ins_hw_en[k] || clr_en[k]),
        .wr_addr(ins_hw_en[k] ? ins_hw_addr : clr_addr[k]),
        .wr_data(ins_hw_en[k] ? ins_hw_data : '0),
        .rd_en  (eng_head_rd || (ins_hr_en && (32'(ins_hr_stream) == k))),
        .rd_addr(eng_head_rd ? hr_addr : ins_hr_addr),
        .rd_data(head_rd_data[k])
    );
  end

  // Read data of the stream addressed two cycles earlier
  always_ff @(posedge clk) begin
    er_stream_pipe <= {er_stream_pipe[0], er_stream};
    hr_stream_pipe <= {hr_stream_pipe[0], hr_stream};
  end

  assign er_data = entry_rd_data[er_stream_pipe[1]];
  assign hr_data = head_rd_data[hr_stream_pipe[1]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  assign idle = running && engine_idle;

endmodule
