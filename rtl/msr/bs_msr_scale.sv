// Store of one scale: samples the integral stream on the s0 grid, runs the Haar producer
// and keeps the row numbering of both rings. At the end of a frame it passes the clamp and
// gap rows through the SII ring, and bs_msr_haar_end closes the frame after the last Haar
// writes, or after replaying the last complete row of a frame cut short. The next frame's
// Haar events wait in bs_msr_hold meanwhile, and a frame that starts while four frame ends
// wait there is refused and stores nothing.
module bs_msr_scale
  import bs_pkg::*;
  import bs_msr_pkg::*;
#(
    parameter int S0 = 2,
    parameter int MAX_WIDTH = 1280,
    localparam int NUM_FRAMES = 1 << FTAG_W
) (
    input logic clk,
    input logic rst_n,

    // Integral stream, registered at the store input
    input logic              in_valid,
    input logic [ POS_W-1:0] in_x,
    input logic [ POS_W-1:0] in_y,
    input logic [ SII_W-1:0] in_value,
    input logic              in_sof,
    input logic              in_eof,
    input logic [FTAG_W-1:0] in_frame,
    input logic [ POS_W-1:0] width,
    input logic [ POS_W-1:0] height,

    // Watermarks
    output logic                                sii_any,
    output logic [  ROWSEQ_W-1:0]               sii_newest,
    output logic [  ROWSEQ_W-1:0]               sii_oldest,
    output logic                                haar_any,
    output logic [  ROWSEQ_W-1:0]               haar_newest,
    output logic [  ROWSEQ_W-1:0]               haar_oldest,
    output logic [ MSR_AGE_W-1:0]               haar_age,
    output logic [NUM_FRAMES-1:0]               fbase_valid,
    output logic [NUM_FRAMES-1:0][ROWSEQ_W-1:0] fbase,
    output logic [NUM_FRAMES-1:0]               closed,
    output logic [NUM_FRAMES-1:0][ROWSEQ_W-1:0] last_seq,

    bs_srd_if.store sii_rd,
    bs_srd_if.store haar_rd
);

  localparam int COLS = msr_cols(MAX_WIDTH, S0);
  localparam int COL_W = $clog2(COLS + 2);
  localparam int SII_COL_W = $clog2(COLS + 1);
  localparam int SII_SLOT_W = $clog2(SII_ROWS);
  localparam int HAAR_SLOT_W = $clog2(HAAR_ROWS);
  localparam int WAIT_W = $clog2(MSR_EOF_WAIT + 1);
  localparam int HOLD_DEPTH = msr_hold_depth(COLS, S0);
  localparam int PENDING_W = $clog2(MSR_HOLD_ENDS + 3);

  function automatic logic [SII_SLOT_W-1:0] sii_slot_next(input logic [SII_SLOT_W-1:0] slot);
    return (slot == SII_SLOT_W'(SII_ROWS - 1)) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [HAAR_SLOT_W-1:0] haar_slot_next(input logic [HAAR_SLOT_W-1:0] slot);
    return (slot == HAAR_SLOT_W'(HAAR_ROWS - 1)) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [1:0] lane_next(input logic [1:0] lane);
    return (lane == 2'd2) ? 2'd0 : lane + 1'b1;
  endfunction

  function automatic logic [1:0] lane_prev(input logic [1:0] lane);
    return (lane == 2'd0) ? 2'd2 : lane - 1'b1;
  endfunction

  // Ring state
  logic [ SII_SLOT_W-1:0] sii_top_slot;
  logic [   ROWSEQ_W-1:0] sii_top_seq;
  logic [HAAR_SLOT_W-1:0] haar_top_slot;
  logic [   ROWSEQ_W-1:0] haar_top_seq;

  // Sampling state
  logic                   open;
  logic [     FTAG_W-1:0] frame;
  logic [      POS_W-1:0] next_x;
  logic [      COL_W-1:0] col;
  logic [      POS_W-1:0] next_y;
  logic [  MSR_IDX_W-1:0] row;
  logic [            1:0] lane;
  logic                   line_open;
  logic                   whole;
  logic                   refused;
  logic [  PENDING_W-1:0] ends_pending;
  logic [   ROWSEQ_W-1:0] end_seq;
  logic [   ROWSEQ_W-1:0] next_fbase;
  logic [ SII_SLOT_W-1:0] sii_line_slot;

  // Position of this beat in the grid. A start of frame applies before its beat, and
  // every line begins at column 0.
  logic [      POS_W-1:0] cur_next_x;
  logic [      COL_W-1:0] cur_col;
  logic [      POS_W-1:0] cur_next_y;
  logic [  MSR_IDX_W-1:0] cur_row;
  logic [            1:0] cur_lane;
  logic [   ROWSEQ_W-1:0] cur_end_seq;
  logic                   cur_open;
  logic                   cur_refused;
  logic                   beat;
  logic                   line_sampled;
  logic                   col_sampled;
  logic                   last_line;
  logic                   line_first;
  logic                   line_end;
  logic                   sample;
  logic                   frame_end;
  logic [ SII_SLOT_W-1:0] cur_sii_slot;

  always_comb begin
    cur_next_x = (in_x == '0) ? POS_W'(S0 - 1) : next_x;
    cur_col = (in_x == '0) ? '0 : col;
    cur_next_y = in_sof ? POS_W'(S0 - 1) : next_y;
    cur_row = in_sof ? '0 : row;
    cur_lane = in_sof ? '0 : lane;
    cur_end_seq = in_sof ? next_fbase : end_seq;
    cur_open = in_sof || open;
    cur_refused = in_sof ? ends_pending >= PENDING_W'(MSR_HOLD_ENDS) : refused;
    beat = in_valid && cur_open && !cur_refused && (in_x < width) && (in_y < height);
    last_line = in_y == height - 1'b1;
    line_sampled = (in_y == cur_next_y) || last_line;
    col_sampled = (in_x == cur_next_x) || (in_x == width - 1'b1);
    line_first = beat && line_sampled && (in_x == '0);
    line_end = beat && line_sampled && (in_x == width - 1'b1);
    sample = beat && line_sampled && col_sampled;
    frame_end = in_eof && open;
    cur_sii_slot = line_first ? sii_slot_next(sii_top_slot) : sii_line_slot;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
      whole <= 1'b0;
      refused <= 1'b0;
      line_open <= 1'b0;
      next_fbase <= ROWSEQ_W'(MSR_SEQ_FIRST);
    end else begin
      if (line_first) begin
        line_open <= 1'b1;
      end else if (line_end || in_sof) begin
        line_open <= 1'b0;
      end
      if (in_sof) begin
        open <= 1'b1;
        whole <= 1'b0;
        refused <= cur_refused;
      end
      if (line_end && last_line) begin
        whole <= 1'b1;
      end
      if (frame_end) begin
        open <= 1'b0;
        next_fbase <= cur_end_seq + (line_end ? ROWSEQ_W'(3) : ROWSEQ_W'(2));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame <= '0;
      next_x <= POS_W'(S0 - 1);
      col <= '0;
      next_y <= POS_W'(S0 - 1);
      row <= '0;
      lane <= '0;
      end_seq <= ROWSEQ_W'(MSR_SEQ_FIRST);
      sii_line_slot <= '0;
    end else begin
      if (in_sof) begin
        frame <= in_frame;
      end
      if (in_valid) begin
        next_x <= sample ? cur_next_x + POS_W'(S0) : cur_next_x;
        col <= sample ? cur_col + 1'b1 : cur_col;
      end
      if (in_sof || line_end) begin
        next_y <= line_end ? cur_next_y + POS_W'(S0) : cur_next_y;
        row <= line_end ? cur_row + 1'b1 : cur_row;
        lane <= line_end ? lane_next(cur_lane) : cur_lane;
        end_seq <= line_end ? cur_end_seq + 1'b1 : cur_end_seq;
      end
      if (line_first) begin
        sii_line_slot <= cur_sii_slot;
      end
    end
  end

  // Write-side events, one cycle after the beat
  logic                   line_adv_q;
  logic                   flush_adv_q;
  logic                   sii_done_q;
  logic                   sii_wr_q;
  logic                   smp_q;
  logic                   sof_q;
  logic [            1:0] sof_d;
  logic [      COL_W-1:0] col_q;
  logic [      SII_W-1:0] value_q;
  logic                   last_q;
  logic                   flush_q;
  logic [            1:0] lane_q;
  logic [  MSR_IDX_W-1:0] row_q;
  logic [     FTAG_W-1:0] frame_q;
  logic [ SII_SLOT_W-1:0] sii_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_adv_q <= 1'b0;
      flush_adv_q <= 1'b0;
      sii_done_q <= 1'b0;
      sii_wr_q <= 1'b0;
      smp_q <= 1'b0;
      sof_q <= 1'b0;
      sof_d <= '0;
    end else begin
      line_adv_q <= line_first;
      flush_adv_q <= line_adv_q && flush_q;
      sii_done_q <= line_end;
      sii_wr_q <= sample;
      smp_q <= sample;
      sof_q <= in_sof;
      sof_d <= {sof_d[0], sof_q};
    end
  end

  always_ff @(posedge clk) begin
    col_q <= cur_col;
    value_q <= in_value;
    last_q <= in_x == width - 1'b1;
    flush_q <= last_line;
    lane_q <= cur_lane;
    row_q <= cur_row;
    frame_q <= in_sof ? in_frame : frame;
    sii_slot_q <= cur_sii_slot;
  end

  // End of frame, sampling side. The end fields are kept from the end-of-frame token to
  // the Haar side, which takes them two cycles later, after a flushed row start of a last
  // line that ended with the frame.
  logic                 frame_end_q;
  logic                 end_q;
  logic                 end_cut;
  logic                 end_whole;
  logic                 end_started;
  logic [          1:0] end_lane;
  logic [MSR_IDX_W-1:0] end_rows;
  logic [ ROWSEQ_W-1:0] end_seq_q;
  logic [   FTAG_W-1:0] end_frame;
  logic [    COL_W-1:0] end_cols;
  logic                 end_refused;
  logic [    COL_W-1:0] open_cols;
  logic                 cut_end;
  logic                 line_started;

  assign cut_end = frame_end && !whole && !(line_end && last_line) && (line_end || cur_row != '0);
  assign line_started = (line_open || line_first) && !line_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_end_q <= 1'b0;
      end_q <= 1'b0;
    end else begin
      frame_end_q <= frame_end;
      end_q <= frame_end_q;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_end) begin
      end_cut <= cut_end;
      end_whole <= whole || (line_end && last_line);
      end_started <= line_started;
      end_lane <= line_end ? cur_lane : lane_prev(cur_lane);
      end_rows <= line_end ? cur_row + 1'b1 : cur_row;
      end_seq_q <= line_end ? cur_end_seq + 1'b1 : cur_end_seq;
      end_frame <= frame;
      end_cols <= open_cols;
      end_refused <= refused;
    end
  end

  // SII end rows. They pass at the same time for a whole and a cut frame, because the
  // next frame's first sampled line comes at least 64 beats after the end.
  logic [  WAIT_W-1:0] sii_wait;
  logic                sii_seq_active;
  logic [ROWSEQ_W-1:0] sii_target;
  logic                sii_seq_go;
  logic                sii_seq_adv;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sii_wait <= '0;
      sii_seq_active <= 1'b0;
    end else begin
      if (frame_end) begin
        sii_wait <= WAIT_W'(MSR_EOF_WAIT);
      end else if (sii_wait != '0) begin
        sii_wait <= sii_wait - 1'b1;
      end
      if (sii_wait == WAIT_W'(1)) begin
        sii_seq_active <= 1'b1;
      end else if (!sii_seq_go) begin
        sii_seq_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sii_wait == WAIT_W'(1)) begin
      sii_target <= end_seq_q + 1'b1;
    end
  end

  assign sii_seq_go  = sii_seq_active && (sii_newest != sii_target);
  assign sii_seq_adv = sii_seq_go && (sii_top_seq == sii_newest);

  // Haar events in arrival order: row starts, flushed row starts, samples and frame ends
  typedef struct packed {
    logic                 adv;
    logic                 flush_adv;
    logic                 smp;
    logic                 last;
    logic                 flush;
    logic [1:0]           lane;
    logic [COL_W-1:0]     col;
    logic [HAAR_W-1:0]    value;
    logic [MSR_IDX_W-1:0] row;
    logic [FTAG_W-1:0]    frame;
  } event_t;

  typedef struct packed {
    logic                 cut;
    logic                 whole;
    logic                 started;
    logic [1:0]           lane;
    logic [MSR_IDX_W-1:0] rows;
    logic [ROWSEQ_W-1:0]  end_seq;
    logic [FTAG_W-1:0]    frame;
    logic [COL_W-1:0]     cols;
  } end_t;

  event_t in_event;
  end_t   in_end;
  event_t ev;
  logic   ev_valid;
  end_t   ev_end;
  logic   ev_end_valid;
  logic   displaced_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // A displaced end is closed at once, so only the fields of its closure are read
  end_t   displaced;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   haar_busy;
  logic   hold_full;
  logic   hold_overflow;
  logic   hold_merge_late;

  assign in_event = '{
      adv: line_adv_q,
      flush_adv: flush_adv_q,
      smp: smp_q,
      last: last_q,
      flush: flush_q,
      lane: lane_q,
      col: col_q,
      value: value_q[HAAR_W-1:0],
      row: row_q,
      frame: frame_q
  };

  assign in_end = '{
      cut: end_cut,
      whole: end_whole,
      started: end_started,
      lane: end_lane,
      rows: end_rows,
      end_seq: end_seq_q,
      frame: end_frame,
      cols: end_cols
  };

  bs_msr_hold #(
      .DEPTH (HOLD_DEPTH),
      .DATA_W($bits(event_t)),
      .END_W ($bits(end_t)),
      .ENDS  (MSR_HOLD_ENDS),
      .SPARE (MSR_HOLD_SPARE)
  ) u_hold (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (line_adv_q || flush_adv_q || smp_q),
      .in_data        (in_event),
      .in_end         (end_q),
      .in_end_data    (in_end),
      .busy           (haar_busy),
      .out_valid      (ev_valid),
      .out_data       (ev),
      .end_valid      (ev_end_valid),
      .end_data       (ev_end),
      .displaced_valid(displaced_valid),
      .displaced_data (displaced),
      .full           (hold_full),
      .overflow       (hold_overflow),
      .end_merge_late (hold_merge_late)
  );

  // Frame ends from their token until the Haar side takes them. A frame that starts while
  // four wait is refused and stores nothing, so an end that finds the four places of the
  // queue taken never has events of its own frame between it and the end it displaces.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ends_pending <= '0;
    end else begin
      ends_pending <= ends_pending + PENDING_W'(frame_end) - PENDING_W'(ev_end_valid)
          - PENDING_W'(displaced_valid);
    end
  end

  // Haar slots. A row start takes the slot after the ring's top, and a flushed row start
  // the one after that, one event later.
  logic                   ev_adv;
  logic                   ev_flush_adv;
  logic                   ev_smp;
  logic [HAAR_SLOT_W-1:0] ev_line_slot;
  logic [HAAR_SLOT_W-1:0] ev_flush_slot;
  logic [HAAR_SLOT_W-1:0] line_slot;
  logic [HAAR_SLOT_W-1:0] flush_slot;

  assign ev_adv = ev_valid && ev.adv;
  assign ev_flush_adv = ev_valid && ev.flush_adv;
  assign ev_smp = ev_valid && ev.smp;
  assign ev_line_slot = ev_adv ? haar_slot_next(haar_top_slot) : line_slot;
  assign ev_flush_slot = ev_flush_adv ? haar_slot_next(haar_top_slot) : flush_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_slot  <= '0;
      flush_slot <= '0;
    end else begin
      if (ev_adv) begin
        line_slot <= ev_line_slot;
      end
      if (ev_flush_adv) begin
        flush_slot <= ev_flush_slot;
      end
    end
  end

  // End of frame, Haar side
  logic                   closing;
  logic [     FTAG_W-1:0] close_frame;
  logic [   ROWSEQ_W-1:0] close_end_seq;
  logic [  MSR_IDX_W-1:0] close_rows;
  logic                   close_whole;
  logic                   haar_seq_active;
  logic                   haar_seq_go;
  logic                   haar_seq_adv;
  logic                   replay_run;
  logic                   replay_adv;
  logic                   replay_last;
  logic [      COL_W-1:0] replay_col;
  logic [  MSR_IDX_W-1:0] replay_row;
  logic [            1:0] replay_lane;
  logic [     FTAG_W-1:0] replay_frame;
  logic [HAAR_SLOT_W-1:0] replay_slot;

  bs_msr_haar_end #(
      .COL_W      (COL_W),
      .RING_SLOT_W(HAAR_SLOT_W)
  ) u_haar_end (
      .clk          (clk),
      .rst_n        (rst_n),
      .end_valid    (ev_end_valid),
      .end_cut      (ev_end.cut),
      .end_whole    (ev_end.whole),
      .end_started  (ev_end.started),
      .end_lane     (ev_end.lane),
      .end_rows     (ev_end.rows),
      .end_seq      (ev_end.end_seq),
      .end_frame    (ev_end.frame),
      .end_cols     (ev_end.cols),
      .hold_full    (hold_full),
      .line_slot    (ev_line_slot),
      .next_slot    (haar_slot_next(haar_top_slot)),
      .top_seq      (haar_top_seq),
      .newest_seq   (haar_newest),
      .busy         (haar_busy),
      .seq_active   (haar_seq_active),
      .seq_go       (haar_seq_go),
      .seq_adv      (haar_seq_adv),
      .closing      (closing),
      .close_frame  (close_frame),
      .close_end_seq(close_end_seq),
      .close_rows   (close_rows),
      .close_whole  (close_whole),
      .replay_run   (replay_run),
      .replay_adv   (replay_adv),
      .replay_last  (replay_last),
      .replay_col   (replay_col),
      .replay_row   (replay_row),
      .replay_lane  (replay_lane),
      .replay_frame (replay_frame),
      .replay_slot  (replay_slot)
  );

  // Frame table
  logic [NUM_FRAMES-1:0][MSR_IDX_W-1:0] frame_cols;
  logic [NUM_FRAMES-1:0][MSR_IDX_W-1:0] sii_last;
  logic [NUM_FRAMES-1:0][MSR_IDX_W-1:0] haar_last;
  logic [NUM_FRAMES-1:0]                frame_whole;

  bs_msr_frames #(
      .S0       (S0),
      .MAX_WIDTH(MAX_WIDTH)
  ) u_frames (
      .clk              (clk),
      .rst_n            (rst_n),
      .sof              (in_sof),
      .sof_frame        (in_frame),
      .sof_fbase        (next_fbase),
      .width            (width),
      .cols_valid       (sof_d[1]),
      .cols_frame       (frame),
      .open_cols        (open_cols),
      .close            (closing),
      .close_frame      (close_frame),
      .close_end_seq    (close_end_seq),
      .close_rows       (close_rows),
      .close_whole      (close_whole),
      .displaced        (displaced_valid),
      .displaced_frame  (displaced.frame),
      .displaced_end_seq(displaced.end_seq),
      .displaced_rows   (displaced.rows),
      .displaced_whole  (displaced.whole),
      .fbase_valid      (fbase_valid),
      .fbase            (fbase),
      .closed           (closed),
      .last_seq         (last_seq),
      .frame_cols       (frame_cols),
      .sii_last         (sii_last),
      .haar_last        (haar_last),
      .frame_whole      (frame_whole)
  );

  // Rings
  logic                                  haar_done;
  logic [   FTAG_W-1:0]                  haar_done_frame;
  logic [MSR_IDX_W-1:0]                  haar_done_row;
  logic [          1:0]                  haar_wr_valid;
  logic [          1:0][HAAR_SLOT_W-1:0] haar_wr_slot;
  logic [          1:0][      COL_W-1:0] haar_wr_col;
  logic [          1:0][   2*HAAR_W-1:0] haar_wr_data;

  bs_msr_ring #(
      .ROWS    (SII_ROWS),
      .COLS    (COLS),
      .DATA_W  (SII_W),
      .HAAR    (1'b0),
      .TOP_INIT(MSR_SEQ_FIRST - 1)
  ) u_sii (
      .clk         (clk),
      .rst_n       (rst_n),
      .adv         (line_adv_q || sii_seq_adv),
      .done        (sii_done_q || sii_seq_go),
      .done_live   (sii_done_q),
      .done_frame  (frame_q),
      .done_row    (row_q),
      .top_slot    (sii_top_slot),
      .top_seq     (sii_top_seq),
      .newest_seq  (sii_newest),
      .oldest_seq  (sii_oldest),
      .any         (sii_any),
      .wr_valid    ({1'b0, sii_wr_q}),
      .wr_slot     ({SII_SLOT_W'(0), sii_slot_q}),
      .wr_col      ({SII_COL_W'(0), SII_COL_W'(col_q)}),
      .wr_data     ({SII_W'(0), value_q}),
      .frame_valid (fbase_valid),
      .frame_base  (fbase),
      .frame_closed(closed),
      .frame_cols  (frame_cols),
      .frame_whole (frame_whole),
      .frame_last  (sii_last),
      .rd          (sii_rd)
  );

  bs_msr_haar #(
      .COLS(COLS),
      .RING_SLOT_W(HAAR_SLOT_W)
  ) u_haar (
      .clk           (clk),
      .rst_n         (rst_n),
      .smp_valid     (ev_smp || replay_run),
      .smp_col       (replay_run ? replay_col : ev.col),
      .smp_value     (ev.value),
      .smp_last      (replay_run ? replay_last : ev.last),
      .smp_flush     (ev.flush || replay_run),
      .smp_replay    (replay_run),
      .smp_lane      (replay_run ? replay_lane : ev.lane),
      .smp_row       (replay_run ? replay_row : ev.row),
      .smp_frame     (replay_run ? replay_frame : ev.frame),
      .smp_slot      (ev_line_slot),
      .smp_flush_slot(replay_run ? replay_slot : ev_flush_slot),
      .wr_valid      (haar_wr_valid),
      .wr_slot       (haar_wr_slot),
      .wr_col        (haar_wr_col),
      .wr_data       (haar_wr_data),
      .done          (haar_done),
      .done_frame    (haar_done_frame),
      .done_row      (haar_done_row)
  );

  bs_msr_ring #(
      .ROWS    (HAAR_ROWS),
      .COLS    (COLS + 1),
      .DATA_W  (2 * HAAR_W),
      .HAAR    (1'b1),
      .TOP_INIT(MSR_SEQ_FIRST - 2)
  ) u_haar_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .adv         (ev_adv || ev_flush_adv || haar_seq_adv || replay_adv),
      .done        (haar_done || haar_seq_go),
      .done_live   (haar_done),
      .done_frame  (haar_done_frame),
      .done_row    (haar_done_row),
      .top_slot    (haar_top_slot),
      .top_seq     (haar_top_seq),
      .newest_seq  (haar_newest),
      .oldest_seq  (haar_oldest),
      .any         (haar_any),
      .wr_valid    (haar_wr_valid),
      .wr_slot     (haar_wr_slot),
      .wr_col      (haar_wr_col),
      .wr_data     (haar_wr_data),
      .frame_valid (fbase_valid),
      .frame_base  (fbase),
      .frame_closed(closed),
      .frame_cols  (frame_cols),
      .frame_whole (frame_whole),
      .frame_last  (haar_last),
      .rd          (haar_rd)
  );

  // Age of the newest Haar row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      haar_age <= '1;
    end else if (haar_done || haar_seq_go) begin
      haar_age <= '0;
    end else if (haar_age != '1) begin
      haar_age <= haar_age + 1'b1;
    end
  end

endmodule
