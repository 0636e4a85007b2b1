// Test plan cover points of the matcher's table side
module bs_cov_match
  import bs_pkg::*;
#(
    parameter int                  NUM_STREAMS  = 4,
    parameter int                  MATCH_PTS    = 2560,
    parameter int                  ACTION_W     = 3,
    parameter logic [ACTION_W-1:0] INS_WAIT     = '0,
    parameter logic [         1:0] REGION_FREE  = 2'd0,
    parameter logic [         1:0] REGION_HELD  = 2'd2,
    parameter logic [         1:0] REGION_CLEAR = 2'd1,
    // The region record comes from the bind, because builds without the matcher do not
    // compile its package
    parameter type                 region_t     = logic
) (
    input logic clk,
    input logic rst_n,
    input logic halt,
    input logic idle,

    // The points read the state, frame and count fields of the regions only
    /* verilator lint_off UNUSEDSIGNAL */
    input region_t [NUM_STREAMS-1:0][MATCH_REGIONS-1:0] regions,
    /* verilator lint_on UNUSEDSIGNAL */

    // Insert stage
    input logic [NUM_STREAMS-1:0]               judged,
    input logic [NUM_STREAMS-1:0][ACTION_W-1:0] action,
    input logic [NUM_STREAMS-1:0]               room,
    input logic                                 ns_valid,
    input logic [   STREAM_W-1:0]               ns_stream,
    input logic [FRAME_NUM_W-1:0]               ns_frame,
    input logic                                 rsv_valid,
    input logic [   STREAM_W-1:0]               rsv_stream,
    input logic                                 rsv_take,
    input logic [FRAME_NUM_W-1:0]               rsv_frame,

    // Record beats as the capture registers them
    input logic                   beat_valid,
    input logic [   STREAM_W-1:0] beat_stream,
    input logic [     BEAT_W-1:0] beat_num,
    input logic [FRAME_NUM_W-1:0] beat_frame,

    // Query order
    input logic                   push_valid,
    input logic                   started,
    input logic [NUM_STREAMS-1:0] query_ready,
    input logic                   query_held,
    input logic                   release_valid,
    input logic [   STREAM_W-1:0] release_stream,
    input logic [FRAME_NUM_W-1:0] release_frame,
    input logic [NUM_STREAMS-1:0] match_done
);

  // Records not stored because their frame's region is full
  logic over_pts;

  always_comb begin
    over_pts = 1'b0;
    for (int r = 0; r < MATCH_REGIONS; r++) begin
      if (ns_valid && (regions[ns_stream][r].state == REGION_HELD)
          && (regions[ns_stream][r].frame_num == ns_frame)
          && (32'(regions[ns_stream][r].count) == MATCH_PTS)) begin
        over_pts = 1'b1;
      end
    end
  end

  // Committed keypoints held at the pending head while every region of the stream is held,
  // while none is free and one is clearing, or while one is free and the frame waits for
  // the done marker of the frame two before it. The insert stage judges the regions of the
  // cycle before its action, so we register their states alongside.
  logic [NUM_STREAMS-1:0] free_before;
  logic [NUM_STREAMS-1:0] clear_before;
  logic [NUM_STREAMS-1:0] wait_held;
  logic [NUM_STREAMS-1:0] wait_clear;
  logic [NUM_STREAMS-1:0] wait_marker;

  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      free_before[k]  <= 1'b0;
      clear_before[k] <= 1'b0;
      for (int r = 0; r < MATCH_REGIONS; r++) begin
        if (regions[k][r].state == REGION_FREE) free_before[k] <= 1'b1;
        if (regions[k][r].state == REGION_CLEAR) clear_before[k] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      logic waiting;
      waiting = judged[k] && (action[k] == INS_WAIT);
      wait_held[k] = waiting && !free_before[k] && !clear_before[k];
      wait_clear[k] = waiting && !free_before[k] && clear_before[k];
      wait_marker[k] = waiting && free_before[k];
    end
  end

  // A frame takes its region after the frame behind it
  logic take_late;

  always_comb begin
    take_late = 1'b0;
    for (int r = 0; r < MATCH_REGIONS; r++) begin
      if (rsv_valid && rsv_take && (regions[rsv_stream][r].state == REGION_HELD)
          && (regions[rsv_stream][r].frame_num == rsv_frame + 1'b1)) begin
        take_late = 1'b1;
      end
    end
  end

  // Queries pushed into the order and not yet started
  int queued;

  always_ff @(posedge clk) begin
    if (!rst_n) queued <= 0;
    else queued <= queued + int'(push_valid) - int'(started);
  end

  // Done markers of frames that sent no record, until their MATCH_DONE. At most two
  // frames of a stream are live, so the frame tag tells them apart.
  logic [NUM_STREAMS-1:0][(1<<FTAG_W)-1:0] sent;
  logic                                    release_empty;
  logic [NUM_STREAMS-1:0]                  empty_armed;

  assign release_empty = release_valid && !sent[release_stream][release_frame[FTAG_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= '0;
      empty_armed <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (release_valid && (32'(release_stream) == k)) begin
          sent[k][release_frame[FTAG_W-1:0]] <= 1'b0;
          empty_armed[k] <= release_empty;
        end else if (match_done[k]) begin
          empty_armed[k] <= 1'b0;
        end
        if (beat_valid && (beat_num == '0) && (32'(beat_stream) == k)) begin
          sent[k][beat_frame[FTAG_W-1:0]] <= 1'b1;
        end
      end
    end
  end

  // The reset edge is taken from a register that starts at 0, so that the random state
  // before the first reset never counts as queries lost
  logic rst_q = 1'b0;

  always_ff @(posedge clk) rst_q <= rst_n;

  cp_match_over_pts :
  cover property (@(posedge clk) disable iff (!rst_n) over_pts);

  cp_match_wait_held :
  cover property (@(posedge clk) disable iff (!rst_n) wait_held != '0);

  cp_match_wait_clear :
  cover property (@(posedge clk) disable iff (!rst_n) wait_clear != '0);

  cp_match_wait_marker :
  cover property (@(posedge clk) disable iff (!rst_n) wait_marker != '0);

  cp_match_take_late :
  cover property (@(posedge clk) disable iff (!rst_n) take_late);

  cp_match_pend_full :
  cover property (@(posedge clk) disable iff (!rst_n) (~room & $past(room)) != '0);

  cp_match_done_empty :
  cover property (@(posedge clk) disable iff (!rst_n) (match_done & empty_armed) != '0);

  cp_match_halt_query :
  cover property (@(posedge clk) disable iff (!rst_n) halt && (query_ready != '0 || query_held));

  cp_match_halt_idle :
  cover property (@(posedge clk) disable iff (!rst_n) halt && idle && queued != 0);

  cp_match_reset_waiting :
  cover property (@(posedge clk) rst_q && !rst_n && queued != 0);

endmodule

bind bs_match bs_cov_match #(
    .NUM_STREAMS (NUM_STREAMS),
    .MATCH_PTS   (MATCH_PTS),
    .ACTION_W    ($bits(bs_match_pkg::ins_action_e)),
    .INS_WAIT    (bs_match_pkg::INS_WAIT),
    .REGION_FREE (bs_match_pkg::REGION_FREE),
    .REGION_HELD (bs_match_pkg::REGION_HELD),
    .REGION_CLEAR(bs_match_pkg::REGION_CLEAR),
    .region_t    (bs_match_pkg::region_t)
) u_cov_match (
    .clk           (clk),
    .rst_n         (rst_n),
    .halt          (halt),
    .idle          (idle),
    .regions       (regions),
    .judged        (u_insert.judged),
    .action        (u_insert.action),
    .room          (u_capture.room),
    .ns_valid      (ns_valid),
    .ns_stream     (ns_stream),
    .ns_frame      (ns_frame),
    .rsv_valid     (rsv_valid),
    .rsv_stream    (rsv_stream),
    .rsv_take      (rsv_take),
    .rsv_frame     (rsv_frame),
    .beat_valid    (u_capture.beat_valid),
    .beat_stream   (u_capture.beat_stream),
    .beat_num      (u_capture.beat_num),
    .beat_frame    (u_capture.rec_hdr.frame_num),
    .push_valid    (push_valid),
    .started       (q_valid && q_ready),
    .query_ready   (u_order.ready & ~u_order.ready_marker),
    .query_held    (u_order.q_valid_r),
    .release_valid (release_valid),
    .release_stream(release_stream),
    .release_frame (release_frame),
    .match_done    (match_done)
);
