// Row scheduler of the detector, layout build (2 streams, 1 lane), netlist against RTL
`timescale 1ns / 1ps
module tb_det_sched_gate;
  localparam int NUM_STREAMS = 2;
  localparam int SID_W = 1;
  localparam int ROWSEQ_W = 16;
  localparam int LINE_PERIOD_W = 16;
  localparam int LB_SLOT_W = 6;
  localparam int LB_SLOTS = 57;
  localparam int POS_W = 12;
  localparam int TOK_W = 3 + 2 + 2 + 16 + POS_W;
  localparam int STIM_W = 3 + NUM_STREAMS * (2 * ROWSEQ_W + LINE_PERIOD_W + 1 + TOK_W
      + ROWSEQ_W + LB_SLOT_W + 2 * POS_W);
  localparam int RESULT_W = 2 + SID_W + 3 * POS_W + LB_SLOT_W + TOK_W + NUM_STREAMS;
  localparam int CYCLES = 8000;
  localparam logic [RESULT_W-1:0] CONTROL = {2'b11, {(RESULT_W - 2 - NUM_STREAMS) {1'b0}},
                                             {NUM_STREAMS{1'b1}}};
  localparam logic [RESULT_W-1:0] VALID = CONTROL;
  localparam int NUM_FIELDS = 10;

  logic                                         clk;
  logic                                         rst_n;
  logic [NUM_STREAMS-1:0][     ROWSEQ_W-1:0] done_seq;
  logic [NUM_STREAMS-1:0][     ROWSEQ_W-1:0] line_seq;
  logic [NUM_STREAMS-1:0][LINE_PERIOD_W-1:0] period;
  logic [NUM_STREAMS-1:0]                    tok_valid;
  logic [NUM_STREAMS-1:0][        TOK_W-1:0] tok;
  logic [NUM_STREAMS-1:0][     ROWSEQ_W-1:0] tok_seq;
  logic [NUM_STREAMS-1:0][    LB_SLOT_W-1:0] tok_slot;
  logic [NUM_STREAMS-1:0][        POS_W-1:0] tok_width;
  logic [NUM_STREAMS-1:0][        POS_W-1:0] tok_height;
  logic                                      issue_free;
  logic                                      hold;
  logic                                      launch;
  logic                                      launch_tok;
  logic [SID_W-1:0]                          launch_stream;
  logic [POS_W-1:0]                          launch_y;
  logic [LB_SLOT_W-1:0]                      launch_slot;
  logic [POS_W-1:0]                          launch_width;
  logic [POS_W-1:0]                          launch_rows;
  logic [TOK_W-1:0]                          launch_token;
  logic [NUM_STREAMS-1:0]                    overrun;

  bs_det_sched
`ifdef BS_GATE_RTL
  #(
      .NUM_STREAMS(NUM_STREAMS),
      .DET_LANES  (1)
  )
`endif
  dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .done_seq     (done_seq),
      .line_seq     (line_seq),
      .period       (period),
      .tok_valid    (tok_valid),
      .tok          (tok),
      .tok_seq      (tok_seq),
      .tok_slot     (tok_slot),
      .tok_width    (tok_width),
      .tok_height   (tok_height),
      .issue_free   (issue_free),
      .hold         (hold),
      .launch       (launch),
      .launch_tok   (launch_tok),
      .launch_stream(launch_stream),
      .launch_y     (launch_y),
      .launch_slot  (launch_slot),
      .launch_width (launch_width),
      .launch_rows  (launch_rows),
      .launch_token (launch_token),
      .overrun      (overrun)
  );

`define BS_GATE_BENCH "tb_det_sched_gate"
`define BS_GATE_INPUTS {rst_n, issue_free, hold, done_seq, line_seq, period, tok_valid, tok, \
    tok_seq, tok_slot, tok_width, tok_height}
`define BS_GATE_OUTPUTS {launch, launch_tok, launch_stream, launch_y, launch_slot, \
    launch_width, launch_rows, launch_token, overrun}

  function automatic string field_name(input int field);
    case (field)
      0: return "launch";
      1: return "launch_tok";
      2: return "launch_stream";
      3: return "launch_y";
      4: return "launch_slot";
      5: return "launch_width";
      6: return "launch_rows";
      7: return "launch_token";
      default: return "overrun";
    endcase
  endfunction

  function automatic int field_width(input int field);
    case (field)
      0, 1: return 1;
      2: return SID_W;
      4: return LB_SLOT_W;
      7: return TOK_W;
      8: return NUM_STREAMS;
      default: return POS_W;
    endcase
  endfunction

`include "bs_gate_vec.svh"

`ifdef BS_GATE_RTL
  initial begin
    if (TOK_W != $bits(bs_pkg::bs_tok_t) || LB_SLOTS != bs_det_pkg::LB_SLOTS
        || LB_SLOT_W != bs_det_pkg::LB_SLOT_W || POS_W != bs_pkg::POS_W) begin
      $fatal(1, "widths differ from bs_pkg and bs_det_pkg");
    end
  end

  // Ingress model per stream: a line every line period, a start token at the first row
  // of a frame and an end token after its last, sometimes truncated, and now and then an
  // epoch-only token between frames
  int                    line_timer   [NUM_STREAMS];
  int                    frame_row    [NUM_STREAMS];
  int                    frame_height [NUM_STREAMS];
  int                    frame_gap    [NUM_STREAMS];
  int                    frame_count  [NUM_STREAMS];
  int                    busy = 0;
  bs_pkg::bs_tok_t       token;

  task automatic new_frame(input int k);
    frame_row[k] = 0;
    frame_height[k] = 24 + int'(random64() % 17);
    frame_gap[k] = int'(random64() % 4);
    period[k] = LINE_PERIOD_W'(30 + random64() % 20);
    tok_width[k] = POS_W'(12 + random64() % 24);
    tok_height[k] = POS_W'(frame_height[k]);
  endtask

  task automatic send_token(input int k, input bit eof, input bit epoch_only, input int rows);
    token = '0;
    token.eof = eof;
    token.epoch_only = epoch_only;
    token.truncated = eof && rows < frame_height[k];
    token.epoch = 2'(frame_count[k] / 3);
    token.frame = 2'(frame_count[k]);
    token.frame_num = 16'(frame_count[k] + 100 * k);
    token.rows = POS_W'(rows);
    tok_valid[k] = 1'b1;
    tok[k] = token;
    tok_seq[k] = line_seq[k];
    tok_slot[k] = LB_SLOT_W'(line_seq[k] % LB_SLOTS);
  endtask

  task automatic drive(input int cycle);
    rst_n = !(cycle < 10 || (cycle >= 3500 && cycle < 3503));
    tok_valid = '0;
    hold = chance(2);
    if (launch) busy = int'(launch_width) + 4 + int'(random64() % 4);
    else if (busy > 0) busy--;
    issue_free = busy == 0 && !(cycle >= 4000 && cycle < 6500);
    if (cycle == 0 || !rst_n) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        line_timer[k] = 7 * k;
        frame_count[k] = 0;
        line_seq[k] = ROWSEQ_W'(1000 * k + 50);
        done_seq[k] = line_seq[k];
        new_frame(k);
        frame_row[k] = -1 - k;
      end
      return;
    end
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (line_timer[k] > 0) begin
        line_timer[k]--;
        continue;
      end
      line_timer[k] = int'(period[k]) - 1;
      line_seq[k]++;
      done_seq[k] = line_seq[k] - ROWSEQ_W'(chance(20));
      if (frame_row[k] < 0) begin
        frame_row[k]++;
        if (frame_row[k] == 0) begin
          if (chance(10)) begin
            send_token(k, 1'b0, 1'b1, 0);
            frame_row[k] = -2;
          end else begin
            send_token(k, 1'b0, 1'b0, 0);
          end
        end
      end else begin
        frame_row[k]++;
        if (frame_row[k] == frame_height[k] || (frame_row[k] > 21 && chance(3))) begin
          send_token(k, 1'b1, 1'b0, frame_row[k]);
          frame_count[k]++;
          new_frame(k);
          frame_row[k] = -1 - frame_gap[k];
        end
      end
    end
  endtask

  // Launch fields matter with a launch, the token with a token launch
  function automatic logic [RESULT_W-1:0] care();
    logic [RESULT_W-1:0] mask;
    mask = CONTROL;
    if (launch) mask[RESULT_W-3-:SID_W+3*POS_W+LB_SLOT_W] = '1;
    if (launch_tok) mask[NUM_STREAMS+:TOK_W] = '1;
    return mask;
  endfunction
`endif

endmodule
