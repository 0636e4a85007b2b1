// Pixel ingress and integral image of one stream. Beats are registered once, so the frame
// logic sees the next beat's tuser early and can close a frame after the pixel before an
// early start of frame. Column sums live in a private RAM, and every integral goes to the
// store and, two columns a word, to the line buffer that only the detector reads.
// The stream index and height bound are not needed inside: the frame height comes from
// the configuration and the row counters are sized by POS_W.
/* verilator lint_off UNUSEDPARAM */
module bs_iig
  import bs_pkg::*;
#(
    parameter int STREAM_ID  = 0,
    parameter int MAX_WIDTH  = 1280,
    parameter int MAX_HEIGHT = 800
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       s_axis_tvalid,
    output logic                       s_axis_tready,
    input  logic         [  PIX_W-1:0] s_axis_tdata,
    input  logic                       s_axis_tuser,
    input  logic                       s_axis_tlast,
    input  bs_cfg_t      [        1:0] cfg,
    input  logic                       arm_pending,
    output logic                       epoch_switch,
    output logic         [EPOCH_W-1:0] epoch,
           bs_int_if.src               int_o,
           bs_lb_if.iig                lb,
    output bs_iig_evt_t                evt
);
  /* verilator lint_on UNUSEDPARAM */

  localparam int COLSUM_W = 18;
  localparam int LB_SLOTS = 57;
  localparam int LB_SLOT_W = 6;
  localparam int XADDR_W = $clog2(MAX_WIDTH);
  localparam int TOK_DELAY = 4;

  typedef struct packed {
    logic                 tok_valid;
    bs_tok_t              tok;
    logic [ROWSEQ_W-1:0]  seq;
    logic [LB_SLOT_W-1:0] slot;
    logic [POS_W-1:0]     width;
    logic [POS_W-1:0]     height;
  } tok_stage_t;

  typedef struct packed {
    logic                 valid;
    logic [POS_W-1:0]     x;
    logic [POS_W-1:0]     y;
    logic [PIX_W-1:0]     pix;
    logic                 eol;
    logic                 first_row;
    logic [LB_SLOT_W-1:0] slot;
    logic [ROWSEQ_W-1:0]  seq;
  } px_stage_t;

  // Input register and epoch
  logic             in_valid;
  logic             in_user;
  logic             in_last;
  logic [PIX_W-1:0] in_pix;
  logic             next_user;

  assign s_axis_tready = rst_n;
  assign epoch_switch = rst_n && s_axis_tvalid && s_axis_tuser && arm_pending;
  assign next_user = rst_n && s_axis_tvalid && s_axis_tuser;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_user <= 1'b0;
      in_last <= 1'b0;
      in_pix <= '0;
      epoch <= '0;
    end else begin
      in_valid <= s_axis_tvalid;
      in_user  <= s_axis_tuser;
      in_last  <= s_axis_tlast;
      in_pix   <= s_axis_tdata;
      if (epoch_switch) begin
        epoch <= epoch + 1'b1;
      end
    end
  end

  // Detector token count. Every token we send holds a place in the detector's queue of
  // TOK_PLACES until the detector pops it, so a frame start is refused while its tokens
  // would not fit. The flags are set from the next count and lag the pops by a cycle.
  localparam int TOK_PLACES = 4;

  logic [2:0] tok_held;
  logic [2:0] tok_held_d;
  logic       tok_sent;
  logic       room_frame;
  logic       room_token;

  // Frame state
  logic                          in_frame;
  logic                          frame_en;
  logic                          skip_line;
  logic                          quiet;
  logic      [        POS_W-1:0] frame_w;
  logic      [        POS_W-1:0] frame_h;
  logic      [LINE_PERIOD_W-1:0] frame_p;
  logic      [      EPOCH_W-1:0] frame_epoch;
  logic      [      EPOCH_W-1:0] tok_epoch;
  logic      [  FRAME_NUM_W-1:0] frame_cnt;
  logic      [  FRAME_NUM_W-1:0] frame_num;
  logic      [        POS_W-1:0] col;
  logic      [        POS_W-1:0] row;
  logic      [     ROWSEQ_W-1:0] seq_next;
  logic      [    LB_SLOT_W-1:0] slot_next;
  logic      [     ROWSEQ_W-1:0] cur_seq;
  logic      [    LB_SLOT_W-1:0] cur_slot;
  logic      [LINE_PERIOD_W-1:0] since_start;
  logic                          have_start;

  // Next-state values
  logic                          in_frame_d;
  logic                          frame_en_d;
  logic                          skip_line_d;
  logic                          quiet_d;
  logic      [        POS_W-1:0] frame_w_d;
  logic      [        POS_W-1:0] frame_h_d;
  logic      [LINE_PERIOD_W-1:0] frame_p_d;
  logic      [      EPOCH_W-1:0] frame_epoch_d;
  logic      [      EPOCH_W-1:0] tok_epoch_d;
  logic      [  FRAME_NUM_W-1:0] frame_cnt_d;
  logic      [  FRAME_NUM_W-1:0] frame_num_d;
  logic      [        POS_W-1:0] col_d;
  logic      [        POS_W-1:0] row_d;
  logic      [     ROWSEQ_W-1:0] seq_next_d;
  logic      [    LB_SLOT_W-1:0] slot_next_d;
  logic      [     ROWSEQ_W-1:0] cur_seq_d;
  logic      [    LB_SLOT_W-1:0] cur_slot_d;
  logic                          line_start;
  logic      [              1:0] ingress_errs_d;
  logic      [              1:0] ingress_pend;
  logic                          timing_err_d;
  logic                          sof_d;
  logic                          epoch_only_d;
  logic                          eof_d;
  logic                          eof_trunc_d;
  logic      [        POS_W-1:0] eof_rows_d;
  px_stage_t                     px_d;
  // Only the ingress fields of the bank are used here
  /* verilator lint_off UNUSEDSIGNAL */
  bs_cfg_t                       cfg_now;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfg_now = cfg[epoch[0]];

  always_comb begin
    in_frame_d = in_frame;
    frame_en_d = frame_en;
    skip_line_d = skip_line;
    quiet_d = quiet;
    frame_w_d = frame_w;
    frame_h_d = frame_h;
    frame_p_d = frame_p;
    frame_epoch_d = frame_epoch;
    tok_epoch_d = tok_epoch;
    frame_cnt_d = frame_cnt;
    frame_num_d = frame_num;
    col_d = col;
    row_d = row;
    seq_next_d = seq_next;
    slot_next_d = slot_next;
    cur_seq_d = cur_seq;
    cur_slot_d = cur_slot;
    line_start = 1'b0;
    ingress_errs_d = '0;
    timing_err_d = 1'b0;
    sof_d = 1'b0;
    epoch_only_d = 1'b0;
    eof_d = 1'b0;
    eof_trunc_d = 1'b0;
    eof_rows_d = '0;
    px_d = '0;

    // Start of frame, unless a second tuser follows at once
    if (in_valid && in_user) begin
      if (next_user) begin
        in_frame_d = 1'b0;
        ingress_errs_d = ingress_errs_d + 1'b1;
        quiet_d = 1'b1;
      end else if (cfg_now.enable ? !room_frame : (epoch != tok_epoch) && !room_token) begin
        // No room for the frame's tokens: discarded like a lone tuser
        in_frame_d = 1'b0;
        ingress_errs_d = ingress_errs_d + 1'b1;
        quiet_d = 1'b1;
      end else begin
        in_frame_d = 1'b1;
        frame_en_d = cfg_now.enable;
        skip_line_d = 1'b0;
        frame_w_d = cfg_now.width;
        frame_h_d = cfg_now.height;
        frame_p_d = cfg_now.line_period;
        frame_epoch_d = epoch;
        tok_epoch_d = epoch;
        col_d = '0;
        row_d = '0;
        if (cfg_now.enable) begin
          sof_d = 1'b1;
          frame_num_d = frame_cnt;
          frame_cnt_d = frame_cnt + 1'b1;
        end else if (epoch != tok_epoch) begin
          // The output epoch of the stream only moves on a start token, so a disabled
          // frame that starts an epoch still sends one, or the next arm is never taken.
          epoch_only_d = 1'b1;
        end
      end
    end

    // Pixel of an open frame
    if (in_valid && in_frame_d && frame_en_d && !(in_user && next_user)) begin
      if (skip_line_d) begin
        if (in_last) begin
          skip_line_d = 1'b0;
        end
      end else begin
        line_start = (col_d == '0);
        if (line_start) begin
          cur_seq_d = seq_next;
          cur_slot_d = slot_next;
          seq_next_d = seq_next + 1'b1;
          slot_next_d = (slot_next == LB_SLOT_W'(LB_SLOTS - 1)) ? '0 : slot_next + 1'b1;
          timing_err_d = have_start && (since_start < frame_p_d);
        end
        px_d.valid = 1'b1;
        px_d.x = col_d;
        px_d.y = row_d;
        px_d.pix = in_pix;
        px_d.eol = (col_d == frame_w_d - 1'b1);
        px_d.first_row = (row_d == '0);
        px_d.slot = cur_slot_d;
        px_d.seq = cur_seq_d;
        if (col_d == frame_w_d - 1'b1) begin
          col_d = '0;
          row_d = row_d + 1'b1;
          if (!in_last) begin
            ingress_errs_d = ingress_errs_d + 1'b1;
            skip_line_d = 1'b1;
          end
          if (row_d == frame_h_d) begin
            in_frame_d = 1'b0;
            eof_d = 1'b1;
            eof_rows_d = frame_h_d;
            quiet_d = !in_last;
          end
        end else if (in_last) begin
          ingress_errs_d = ingress_errs_d + 1'b1;
          in_frame_d = 1'b0;
          eof_d = 1'b1;
          eof_trunc_d = 1'b1;
          eof_rows_d = row_d;
          quiet_d = 1'b1;
        end else begin
          col_d = col_d + 1'b1;
        end
      end
    end else if (in_valid && !in_user && !in_frame_d && !quiet) begin
      ingress_errs_d = ingress_errs_d + 1'b1;
      quiet_d = 1'b1;
    end

    // Early start of frame closes the open frame after this beat
    if (next_user && in_frame_d) begin
      in_frame_d = 1'b0;
      quiet_d = 1'b1;
      if (frame_en_d) begin
        ingress_errs_d = ingress_errs_d + 1'b1;
        eof_d = 1'b1;
        eof_trunc_d = 1'b1;
        eof_rows_d = row_d;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
      frame_en <= 1'b0;
      skip_line <= 1'b0;
      quiet <= 1'b1;
      frame_w <= '0;
      frame_h <= '0;
      frame_p <= '0;
      frame_epoch <= '0;
      tok_epoch <= '0;
      frame_cnt <= '0;
      frame_num <= '0;
      col <= '0;
      row <= '0;
      seq_next <= '0;
      slot_next <= '0;
      cur_seq <= '1;
      cur_slot <= '0;
      since_start <= '0;
      have_start <= 1'b0;
    end else begin
      in_frame <= in_frame_d;
      frame_en <= frame_en_d;
      skip_line <= skip_line_d;
      quiet <= quiet_d;
      frame_w <= frame_w_d;
      frame_h <= frame_h_d;
      frame_p <= frame_p_d;
      frame_epoch <= frame_epoch_d;
      tok_epoch <= tok_epoch_d;
      frame_cnt <= frame_cnt_d;
      frame_num <= frame_num_d;
      col <= col_d;
      row <= row_d;
      seq_next <= seq_next_d;
      slot_next <= slot_next_d;
      cur_seq <= cur_seq_d;
      cur_slot <= cur_slot_d;
      if (line_start) begin
        since_start <= LINE_PERIOD_W'(1);
        have_start  <= 1'b1;
      end else if (since_start != '1) begin
        since_start <= since_start + 1'b1;
      end
    end
  end

  // A frame that ends on its own tuser beat sends its start token in that cycle and its end
  // token in the next, with the end fields held. The next cycle never has a token of its
  // own, because a tuser beat right behind would have discarded this one.
  logic             eof_late;
  logic             eof_late_trunc;
  logic [POS_W-1:0] eof_late_rows;
  logic             eof_tok;
  logic             eof_tok_trunc;
  logic [POS_W-1:0] eof_tok_rows;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eof_late <= 1'b0;
      eof_late_trunc <= 1'b0;
      eof_late_rows <= '0;
    end else begin
      eof_late <= sof_d && eof_d;
      eof_late_trunc <= eof_trunc_d;
      eof_late_rows <= eof_rows_d;
    end
  end

  assign eof_tok = (eof_d && !sof_d) || eof_late;
  assign eof_tok_trunc = eof_late ? eof_late_trunc : eof_trunc_d;
  assign eof_tok_rows = eof_late ? eof_late_rows : eof_rows_d;

  // Tokens held by the detector
  assign tok_sent = sof_d || epoch_only_d || eof_d || eof_late;
  assign tok_held_d = tok_held + 3'(tok_sent) - 3'(lb.tok_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tok_held <= '0;
      room_frame <= 1'b1;
      room_token <= 1'b1;
    end else begin
      tok_held <= tok_held_d;
      room_frame <= tok_held_d <= 3'(TOK_PLACES - 2);
      room_token <= tok_held_d <= 3'(TOK_PLACES - 1);
    end
  end

  // Events
  // A long line and an early tuser can fall on one beat. Both count, so the second error
  // is held and reported in the next cycle.
  logic [2:0] ingress_total;

  assign ingress_total = 3'(ingress_errs_d) + 3'(ingress_pend);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt <= '0;
      ingress_pend <= '0;
    end else begin
      evt.ingress_err <= (ingress_total != '0);
      evt.timing_err <= timing_err_d;
      if (ingress_total == '0) begin
        ingress_pend <= '0;
      end else if (ingress_total > 3'd3) begin
        ingress_pend <= 2'd3;
      end else begin
        ingress_pend <= 2'(ingress_total - 1'b1);
      end
    end
  end

  // Tokens, delayed to meet their pixels at the outputs
  tok_stage_t tok_d;
  tok_stage_t tok_pipe[TOK_DELAY];

  always_comb begin
    tok_d = '0;
    tok_d.tok_valid = tok_sent;
    tok_d.tok.eof = eof_tok;
    tok_d.tok.epoch_only = epoch_only_d;
    tok_d.tok.truncated = eof_tok_trunc;
    tok_d.tok.epoch = frame_epoch_d;
    tok_d.tok.frame = frame_num_d[FTAG_W-1:0];
    tok_d.tok.frame_num = frame_num_d;
    tok_d.tok.rows = eof_tok_rows;
    tok_d.seq = seq_next;
    tok_d.slot = slot_next;
    tok_d.width = frame_w_d;
    tok_d.height = frame_h_d;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < TOK_DELAY; i++) begin
        tok_pipe[i] <= '0;
      end
    end else begin
      tok_pipe[0] <= tok_d;
      for (int i = 1; i < TOK_DELAY; i++) begin
        tok_pipe[i] <= tok_pipe[i-1];
      end
    end
  end

  // Column sums
  px_stage_t px_s2;
  px_stage_t px_s3;
  // The last stage needs no pixel or first-row flag
  /* verilator lint_off UNUSEDSIGNAL */
  px_stage_t px_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [COLSUM_W-1:0] colsum_rd;
  logic [COLSUM_W-1:0] colsum_s3;
  logic [COLSUM_W-1:0] colsum_s4;

  bs_ram_1r1w #(
      .DEPTH (MAX_WIDTH),
      .WIDTH (COLSUM_W),
      .RD_LAT(2)
  ) u_colsum (
      .clk    (clk),
      .wr_en  (px_s3.valid),
      .wr_addr(px_s3.x[XADDR_W-1:0]),
      .wr_data(colsum_s3),
      .rd_en  (px_d.valid),
      .rd_addr(px_d.x[XADDR_W-1:0]),
      .rd_data(colsum_rd)
  );

  assign colsum_s3 = (px_s3.first_row ? '0 : colsum_rd) + COLSUM_W'(px_s3.pix);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      px_s2 <= '0;
      px_s3 <= '0;
      px_s4 <= '0;
    end else begin
      px_s2 <= px_d;
      px_s3 <= px_s2;
      px_s4 <= px_s3;
    end
  end

  always_ff @(posedge clk) begin
    colsum_s4 <= colsum_s3;
  end

  // Row integral
  logic [SII_W-1:0] row_acc;
  logic [SII_W-1:0] integral;

  assign integral = ((px_s4.x == '0) ? '0 : row_acc) + SII_W'(colsum_s4);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_acc <= '0;
    end else if (px_s4.valid) begin
      row_acc <= integral;
    end
  end

  // Store stream. Its output register is one stage past the line buffer's token tap,
  // so the tokens are taken one stage earlier to leave with their pixels.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_o.valid <= 1'b0;
      int_o.x <= '0;
      int_o.y <= '0;
      int_o.value <= '0;
      int_o.eol <= 1'b0;
      int_o.tok_valid <= 1'b0;
      int_o.tok <= '0;
    end else begin
      int_o.valid <= px_s4.valid;
      int_o.x <= px_s4.x;
      int_o.y <= px_s4.y;
      int_o.value <= integral;
      int_o.eol <= px_s4.eol;
      int_o.tok_valid <= tok_pipe[TOK_DELAY-2].tok_valid && !tok_pipe[TOK_DELAY-2].tok.epoch_only;
      int_o.tok <= tok_pipe[TOK_DELAY-2].tok;
    end
  end

  // Line buffer
  bs_iig_lb #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_lb (
      .clk       (clk),
      .rst_n     (rst_n),
      .px_valid  (px_s4.valid),
      .px_x      (px_s4.x),
      .px_eol    (px_s4.eol),
      .px_slot   (px_s4.slot),
      .px_seq    (px_s4.seq),
      .px_value  (integral[LB_W-1:0]),
      .tok_valid (tok_pipe[TOK_DELAY-1].tok_valid),
      .tok       (tok_pipe[TOK_DELAY-1].tok),
      .tok_seq   (tok_pipe[TOK_DELAY-1].seq),
      .tok_slot  (tok_pipe[TOK_DELAY-1].slot),
      .tok_width (tok_pipe[TOK_DELAY-1].width),
      .tok_height(tok_pipe[TOK_DELAY-1].height),
      .line_seq  (cur_seq),
      .period    (frame_p),
      .lb        (lb)
  );

endmodule
