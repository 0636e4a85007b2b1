// Head evaluator of the scheduler, netlist against RTL. The scale is 0 by default, and
// BS_GATE_SCALE<n> selects another.
`timescale 1ns / 1ps
module tb_sched_eval_gate;
`ifdef BS_GATE_SCALE3
  localparam int SCALE = 3;
`elsif BS_GATE_SCALE2
  localparam int SCALE = 2;
`elsif BS_GATE_SCALE1
  localparam int SCALE = 1;
`else
  localparam int SCALE = 0;
`endif
  localparam int CFG_W = 345;
  localparam int POINT_W = 169;
  localparam int ROWSEQ_W = 16;
  localparam int AGE_W = 19;
  localparam int TIME_W = 28;
  localparam int SCALES = 4;
  localparam int TAGS = 4;
  localparam int WM_W = 2 * SCALES + 4 * SCALES * ROWSEQ_W + SCALES * AGE_W
      + 2 * SCALES * TAGS + 2 * SCALES * TAGS * ROWSEQ_W;
  localparam int STIM_W = 6 + 2 * CFG_W + POINT_W + WM_W + 2;
  localparam int RESULT_W = 6 + TIME_W;
  localparam int CYCLES = 5000;
  localparam logic [RESULT_W-1:0] CONTROL = '1;
  localparam logic [RESULT_W-1:0] VALID = {1'b1, 1'b0, 1'b0, 2'b11, {(1 + TIME_W) {1'b0}}};
  localparam int NUM_FIELDS = 7;

  logic                                 clk;
  logic                                 rst_n;
  logic [2*CFG_W-1:0]                   cfg;
  logic                                 head_valid;
  logic [POINT_W-1:0]                   head;
  logic                                 pop;
  logic [SCALES-1:0]                    sii_any;
  logic [SCALES*ROWSEQ_W-1:0]           sii_newest;
  logic [SCALES*ROWSEQ_W-1:0]           sii_oldest;
  logic [SCALES-1:0]                    haar_any;
  logic [SCALES*ROWSEQ_W-1:0]           haar_newest;
  logic [SCALES*ROWSEQ_W-1:0]           haar_oldest;
  logic [SCALES*AGE_W-1:0]              haar_age;
  logic [SCALES*TAGS-1:0]               fbase_valid;
  logic [SCALES*TAGS*ROWSEQ_W-1:0]      fbase;
  logic [SCALES*TAGS-1:0]               closed;
  logic [SCALES*TAGS*ROWSEQ_W-1:0]      last_seq;
  logic                                 newest_valid;
  logic [1:0]                           newest_frame;
  logic [1:0]                           out_epoch;
  logic                                 flags_ok;
  logic                                 stale;
  logic                                 epoch_ok;
  logic                                 ready;
  logic                                 dead;
  logic                                 upright;
  logic [TIME_W-1:0]                    time_left;

`ifdef BS_GATE_RTL
  bs_sched_eval_flat #(
      .SCALE(SCALE)
  ) dut (
`else
  bs_sched_eval dut (
`endif
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .head_valid      (head_valid),
      .head            (head),
      .pop             (pop),
      .\wm.sii_any     (sii_any),
      .\wm.sii_newest  (sii_newest),
      .\wm.sii_oldest  (sii_oldest),
      .\wm.haar_any    (haar_any),
      .\wm.haar_newest (haar_newest),
      .\wm.haar_oldest (haar_oldest),
      .\wm.haar_age    (haar_age),
      .\wm.fbase_valid (fbase_valid),
      .\wm.fbase       (fbase),
      .\wm.closed      (closed),
      .\wm.last_seq    (last_seq),
      .newest_valid    (newest_valid),
      .newest_frame    (newest_frame),
      .out_epoch       (out_epoch),
      .flags_ok        (flags_ok),
      .stale           (stale),
      .epoch_ok        (epoch_ok),
      .ready           (ready),
      .dead            (dead),
      .upright         (upright),
      .time_left       (time_left)
  );

`define BS_GATE_BENCH "tb_sched_eval_gate"
`define BS_GATE_INPUTS {rst_n, head_valid, pop, newest_valid, newest_frame, cfg, head, \
    sii_any, sii_newest, sii_oldest, haar_any, haar_newest, haar_oldest, haar_age, \
    fbase_valid, fbase, closed, last_seq, out_epoch}
`define BS_GATE_OUTPUTS {flags_ok, stale, epoch_ok, ready, dead, upright, time_left}

  function automatic string field_name(input int field);
    case (field)
      0: return "flags_ok";
      1: return "stale";
      2: return "epoch_ok";
      3: return "ready";
      4: return "dead";
      5: return "upright";
      default: return "time_left";
    endcase
  endfunction

  function automatic int field_width(input int field);
    return field == 6 ? TIME_W : 1;
  endfunction

`include "bs_gate_vec.svh"

`ifdef BS_GATE_RTL
  initial begin
    if (CFG_W != $bits(bs_pkg::bs_cfg_t) || POINT_W != $bits(bs_pkg::bs_point_t)
        || ROWSEQ_W != bs_pkg::ROWSEQ_W || AGE_W != bs_pkg::LINE_PERIOD_W + 3
        || TIME_W != bs_sched_pkg::TIME_W || SCALES != bs_pkg::NUM_SCALES
        || TAGS != 1 << bs_pkg::FTAG_W) begin
      $fatal(1, "widths differ from bs_pkg and bs_sched_pkg");
    end
  end

  // A head's rows sit around a base row that is random, so that sequence numbers wrap
  // now and then. The watermarks of its scale are set around the same rows, so that the
  // head is ready or not, closes or not, and its time left ranges from none to plenty.
  logic [ROWSEQ_W-1:0] base_row = '0;
  int                  head_left = 0;
  int                  pop_left = 0;
  int                  idle_left = 0;

  function automatic logic [ROWSEQ_W-1:0] near(input int low, input int high);
    return base_row + ROWSEQ_W'(low + int'(random64() % (high - low + 1)));
  endfunction

  task automatic pick_config();
    bs_pkg::bs_cfg_t bank;
    for (int b = 0; b < 2; b++) begin
      bank = CFG_W'({random_wide()});
      bank.enable = chance(85);
      bank.upright = chance(30);
      bank.height = 12'(32 + random64() % 289);
      bank.line_period = 16'(chance(80) ? 320 + random64() % 2000 : random64());
      if (chance(10)) bank = '0;
      cfg[b*CFG_W+:CFG_W] = bank;
    end
  endtask

  task automatic pick_head();
    bs_pkg::bs_point_t point;
    point = POINT_W'({random_wide()});
    base_row = chance(20) ? ROWSEQ_W'(16'hFFC0 + random64() % 128) : ROWSEQ_W'(random64());
    point.desc_top = base_row;
    point.desc_bot = base_row + 16'd34;
    point.ori_top = base_row + 16'(random64() % 12);
    point.ori_bot = point.ori_top + 16'd15;
    head = point;
  endtask

  // Watermarks of every scale, those of the head's scale near its rows
  task automatic pick_watermarks();
    for (int s = 0; s < SCALES; s++) begin
      sii_any[s] = chance(90);
      haar_any[s] = chance(90);
      sii_newest[s*ROWSEQ_W+:ROWSEQ_W] = near(-20, 80);
      haar_newest[s*ROWSEQ_W+:ROWSEQ_W] = near(-20, 80);
      sii_oldest[s*ROWSEQ_W+:ROWSEQ_W] = near(-60, 10);
      haar_oldest[s*ROWSEQ_W+:ROWSEQ_W] = near(-60, 10);
      haar_age[s*AGE_W+:AGE_W] = AGE_W'(chance(80) ? random64() % 8000 : random64());
      for (int t = 0; t < TAGS; t++) begin
        fbase_valid[s*TAGS+t] = chance(80);
        closed[s*TAGS+t] = chance(25);
        fbase[(s*TAGS+t)*ROWSEQ_W+:ROWSEQ_W] = near(-200, 10);
        last_seq[(s*TAGS+t)*ROWSEQ_W+:ROWSEQ_W] = near(0, 90);
      end
    end
  endtask

  // A head stays for 10 to 60 cycles, is popped for two cycles as the scheduler's pop and
  // its registered copy are, and the next follows after 0 to 3 cycles. Rows complete
  // now and then while it waits, and the ledger and epoch move at random.
  task automatic drive(input int cycle);
    int tag;
    rst_n = !(cycle < 10 || (cycle >= 2600 && cycle < 2603));
    if (cycle == 0 || cycle % 400 == 0) pick_config();
    if (cycle == 0) begin
      pick_head();
      pick_watermarks();
      newest_valid = 1'b0;
      newest_frame = '0;
      out_epoch = '0;
      head_valid = 1'b0;
      pop = 1'b0;
    end
    pop = 1'b0;
    if (pop_left > 0) begin
      pop = 1'b1;
      pop_left--;
      if (pop_left == 0) begin
        head_valid = 1'b0;
        idle_left = int'(random64() % 4);
      end
    end else if (!head_valid) begin
      if (idle_left > 0) begin
        idle_left--;
      end else begin
        pick_head();
        pick_watermarks();
        head_valid = 1'b1;
        head_left = 10 + int'(random64() % 51);
        out_epoch = chance(80) ? head[POINT_W-5-:2] : 2'(random64());
      end
    end else if (head_left > 0) begin
      head_left--;
    end else begin
      pop = 1'b1;
      pop_left = 1;
    end
    if (chance(15)) begin
      haar_newest[SCALE*ROWSEQ_W+:ROWSEQ_W] += 1'b1;
      haar_age[SCALE*AGE_W+:AGE_W] = '0;
    end else begin
      haar_age[SCALE*AGE_W+:AGE_W] += 1'b1;
    end
    if (chance(15)) sii_newest[SCALE*ROWSEQ_W+:ROWSEQ_W] += 1'b1;
    if (chance(3)) begin
      tag = int'(random64() % TAGS);
      closed[SCALE*TAGS+tag] = !closed[SCALE*TAGS+tag];
    end
    if (chance(5)) begin
      newest_valid = chance(80);
      newest_frame = 2'(random64());
    end
  endtask

  function automatic logic [RESULT_W-1:0] care();
    return '1;
  endfunction
`endif

endmodule
