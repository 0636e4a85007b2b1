// Queue ahead of the sub-pixel solve (512 entries), netlist against RTL
`timescale 1ns / 1ps
module tb_nms_fifo_gate;
  localparam int ENT_W = 401;
  localparam int TOK_W = 35;
  localparam int DEPTH = 512;
  localparam int HOLD_FREE = 64;
  localparam int STIM_W = 4 + 2 * ENT_W;
  localparam int RESULT_W = 2 + ENT_W;
  localparam int CYCLES = 6000;
  localparam logic [RESULT_W-1:0] CONTROL = {1'b1, {ENT_W{1'b0}}, 1'b1};
  localparam logic [RESULT_W-1:0] VALID = {{(ENT_W + 1) {1'b0}}, 1'b1};
  localparam int NUM_FIELDS = 3;

  logic             clk;
  logic             rst_n;
  logic [ENT_W-1:0] ent1;
  logic             ent1_valid;
  logic [ENT_W-1:0] ent2;
  logic             ent2_valid;
  logic             pause;
  logic             hold;
  logic [ENT_W-1:0] head;
  logic             head_valid;

  bs_nms_fifo
`ifdef BS_GATE_RTL
  #(
      .DEPTH    (DEPTH),
      .HOLD_FREE(HOLD_FREE)
  )
`endif
  dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .ent1      (ent1),
      .ent1_valid(ent1_valid),
      .ent2      (ent2),
      .ent2_valid(ent2_valid),
      .pause     (pause),
      .hold      (hold),
      .head      (head),
      .head_valid(head_valid)
  );

`define BS_GATE_BENCH "tb_nms_fifo_gate"
`define BS_GATE_INPUTS {rst_n, ent1_valid, ent2_valid, pause, ent1, ent2}
`define BS_GATE_OUTPUTS {hold, head, head_valid}

  function automatic string field_name(input int field);
    case (field)
      0: return "hold";
      1: return "head";
      default: return "head_valid";
    endcase
  endfunction

  function automatic int field_width(input int field);
    return field == 1 ? ENT_W : 1;
  endfunction

`include "bs_gate_vec.svh"

`ifdef BS_GATE_RTL
  initial begin
    if (ENT_W != $bits(bs_nms_pkg::bs_nms_ent_t) || TOK_W != $bits(bs_pkg::bs_tok_t)) begin
      $fatal(1, "widths differ from bs_pkg and bs_nms_pkg");
    end
  end

  // One entry: a maximum with random fields, or now and then a start or end token
  function automatic logic [ENT_W-1:0] pick_entry();
    bs_nms_pkg::bs_nms_ent_t entry;
    entry = ENT_W'({random_wide()});
    entry.valid = 1'b1;
    entry.is_tok = chance(8);
    entry.tok.eof = entry.is_tok && chance(50);
    return entry;
  endfunction

  // Entries arrive in bursts of one or two a cycle while hold is low, and at the rate of
  // a row in between. The reader is paused for up to 40 cycles after each end token, as
  // the threshold wait does, and once for 600 cycles so that the queue fills to hold.
  int pause_left = 0;
  int rate = 50;

  task automatic drive(input int cycle);
    rst_n = !(cycle < 10 || (cycle >= 3000 && cycle < 3003));
    ent1 = ENT_W'({random_wide()});
    ent2 = ENT_W'({random_wide()});
    ent1_valid = 1'b0;
    ent2_valid = 1'b0;
    if (cycle % 250 == 0) rate = int'(random64() % 100);
    if (head_valid && head[ENT_W-2] && head[TOK_W-1]) pause_left = int'(random64() % 41);
    if (cycle == 1200 || cycle == 4200) pause_left = 600;
    pause = pause_left > 0;
    if (pause_left > 0) pause_left--;
    if (!rst_n) begin
      pause = 1'b0;
      pause_left = 0;
      return;
    end
    if (!hold && chance(rate)) begin
      ent1_valid = chance(70);
      ent2_valid = chance(50);
      if (ent1_valid) ent1 = pick_entry();
      if (ent2_valid) ent2 = pick_entry();
    end
    ent1[ENT_W-1] = ent1_valid;
    ent2[ENT_W-1] = ent2_valid;
  endtask

  function automatic logic [RESULT_W-1:0] care();
    return head_valid ? '1 : CONTROL;
  endfunction
`endif

endmodule
