// Read address generator of the descriptor unit, netlist against RTL
`timescale 1ns / 1ps
module tb_desc_addr_gate;
  localparam int COORD_W = 16;
  localparam int SCALE_W = 2;
  localparam int TRIG_W = 16;
  localparam int SMP_COORD_W = 24;
  localparam int STIM_W = 2 + 2 * COORD_W + SCALE_W + 2 * TRIG_W;
  localparam int RESULT_W = 3 + 2 * SMP_COORD_W;
  localparam int CYCLES = 4200;
  localparam logic [RESULT_W-1:0] CONTROL = {2'b11, {(2 * SMP_COORD_W) {1'b0}}, 1'b1};
  localparam logic [RESULT_W-1:0] VALID = {2'b01, {(2 * SMP_COORD_W + 1) {1'b0}}};
  localparam int NUM_FIELDS = 5;

  logic                          clk;
  logic                          rst_n;
  logic                          start;
  logic        [    COORD_W-1:0] start_x;
  logic        [    COORD_W-1:0] start_y;
  logic        [    SCALE_W-1:0] start_scale;
  logic signed [     TRIG_W-1:0] start_cos;
  logic signed [     TRIG_W-1:0] start_sin;
  logic                          idle;
  logic                          req_valid;
  logic signed [SMP_COORD_W-1:0] req_u;
  logic signed [SMP_COORD_W-1:0] req_v;
  logic                          req_last;

  bs_desc_addr dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .start_x    (start_x),
      .start_y    (start_y),
      .start_scale(start_scale),
      .start_cos  (start_cos),
      .start_sin  (start_sin),
      .idle       (idle),
      .req_valid  (req_valid),
      .req_u      (req_u),
      .req_v      (req_v),
      .req_last   (req_last)
  );

`define BS_GATE_BENCH "tb_desc_addr_gate"
`define BS_GATE_INPUTS {rst_n, start, start_x, start_y, start_scale, start_cos, start_sin}
`define BS_GATE_OUTPUTS {idle, req_valid, req_u, req_v, req_last}

  function automatic string field_name(input int field);
    case (field)
      0: return "idle";
      1: return "req_valid";
      2: return "req_u";
      3: return "req_v";
      default: return "req_last";
    endcase
  endfunction

  function automatic int field_width(input int field);
    return field == 2 || field == 3 ? SMP_COORD_W : 1;
  endfunction

`include "bs_gate_vec.svh"

`ifdef BS_GATE_RTL
  initial begin
    if (COORD_W != bs_pkg::COORD_W || SCALE_W != bs_pkg::SCALE_W || TRIG_W != bs_pkg::TRIG_W
        || SMP_COORD_W != bs_pkg::SMP_COORD_W) begin
      $fatal(1, "widths differ from bs_pkg");
    end
  end

  // Angles on the axes and diagonals (unit length 16384), else random
  task automatic pick_angle();
    case (int'(random64() % 6))
      0: begin start_cos = 16'sd16384; start_sin = 16'sd0; end
      1: begin start_cos = 16'sd0; start_sin = -16'sd16384; end
      2: begin start_cos = 16'sd11585; start_sin = 16'sd11585; end
      3: begin start_cos = -16'sd11585; start_sin = -16'sd11585; end
      default: begin
        start_cos = TRIG_W'(signed'(15'(random64())));
        start_sin = TRIG_W'(signed'(15'(random64())));
      end
    endcase
  endtask

  int gap = 0;
  int starts = 0;

  // A start whenever the generator is idle, after a gap that is 0 now and then, and a
  // reset in the middle of the third walk
  task automatic drive(input int cycle);
    rst_n = !(cycle < 10 || (cycle >= 1500 && cycle < 1503));
    start = 1'b0;
    if (!rst_n) return;
    if (idle && gap > 0) gap--;
    else if (idle) begin
      start = 1'b1;
      starts++;
      start_x = chance(20) ? COORD_W'(random64() % 64) : COORD_W'(random64());
      start_y = chance(20) ? COORD_W'(random64() % 64) : COORD_W'(random64());
      start_scale = SCALE_W'(random64());
      pick_angle();
      gap = chance(40) ? 0 : int'(random64() % 20);
    end
  endtask

  function automatic logic [RESULT_W-1:0] care();
    return req_valid ? '1 : CONTROL;
  endfunction
`endif

endmodule
