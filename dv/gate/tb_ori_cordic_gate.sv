// Angle CORDIC of the orientation unit, netlist against RTL, in either of its two sizes
`timescale 1ns / 1ps
module tb_ori_cordic_gate;
`ifdef BS_GATE_FINAL_CORDIC
  localparam int IN_W = 27;
  localparam int CW = 29;
  localparam bit COMPANION = 1'b1;
  localparam int PAYLOAD_W = 1;
`else
  localparam int IN_W = 25;
  localparam int CW = 27;
  localparam bit COMPANION = 1'b0;
  localparam int PAYLOAD_W = 2;
`endif
  localparam int ZANGLE_W = 20;
  localparam int COMPANION_W = 21;
  localparam int STIM_W = 2 + 2 * IN_W + PAYLOAD_W;
  localparam int RESULT_W = 1 + ZANGLE_W + 2 * COMPANION_W + PAYLOAD_W;
  localparam int CYCLES = 3000;
  localparam logic [RESULT_W-1:0] CONTROL = {1'b1, {(RESULT_W - 1) {1'b0}}};
  localparam logic [RESULT_W-1:0] VALID = CONTROL;
  localparam int NUM_FIELDS = 5;

  logic                          clk;
  logic                          rst_n;
  logic                          in_valid;
  logic signed [       IN_W-1:0] in_x;
  logic signed [       IN_W-1:0] in_y;
  logic        [  PAYLOAD_W-1:0] in_payload;
  logic                          out_valid;
  logic        [   ZANGLE_W-1:0] out_angle;
  logic signed [COMPANION_W-1:0] out_cos;
  logic signed [COMPANION_W-1:0] out_sin;
  logic        [  PAYLOAD_W-1:0] out_payload;

  bs_ori_cordic
`ifdef BS_GATE_RTL
  #(
      .IN_W     (IN_W),
      .CW       (CW),
      .COMPANION(COMPANION),
      .PAYLOAD_W(PAYLOAD_W)
  )
`endif
  dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_x       (in_x),
      .in_y       (in_y),
      .in_payload (in_payload),
      .out_valid  (out_valid),
      .out_angle  (out_angle),
      .out_cos    (out_cos),
      .out_sin    (out_sin),
      .out_payload(out_payload)
  );

`define BS_GATE_BENCH "tb_ori_cordic_gate"
`define BS_GATE_INPUTS {rst_n, in_valid, in_x, in_y, in_payload}
`define BS_GATE_OUTPUTS {out_valid, out_angle, out_cos, out_sin, out_payload}

  function automatic string field_name(input int field);
    case (field)
      0: return "out_valid";
      1: return "out_angle";
      2: return "out_cos";
      3: return "out_sin";
      default: return "out_payload";
    endcase
  endfunction

  function automatic int field_width(input int field);
    case (field)
      0: return 1;
      1: return ZANGLE_W;
      2, 3: return COMPANION_W;
      default: return PAYLOAD_W;
    endcase
  endfunction

`include "bs_gate_vec.svh"

`ifdef BS_GATE_RTL
  initial begin
    if (ZANGLE_W != bs_ori_pkg::ZANGLE_W || COMPANION_W != bs_ori_pkg::COMPANION_W) begin
      $fatal(1, "widths differ from bs_ori_pkg");
    end
  end

  localparam logic signed [IN_W-1:0] MAX = {1'b0, {(IN_W - 1) {1'b1}}};

  // Axes, diagonals, the largest values and small vectors, else random
  task automatic pick_vector();
    logic signed [IN_W-1:0] a;
    a = IN_W'(random64());
    case (int'(random64() % 12))
      0: begin in_x = a; in_y = '0; end
      1: begin in_x = '0; in_y = a; end
      2: begin in_x = a; in_y = a; end
      3: begin in_x = a; in_y = -a; end
      4: begin in_x = chance(50) ? MAX : -MAX; in_y = chance(50) ? MAX : -MAX; end
      5: begin in_x = IN_W'(signed'(3'(random64()))); in_y = IN_W'(signed'(3'(random64()))); end
      6: begin in_x = '0; in_y = '0; end
      default: begin in_x = a; in_y = IN_W'(random64()); end
    endcase
  endtask

  // Traffic in phases: gaps, back to back, a reset in mid-traffic and traffic after it
  task automatic drive(input int cycle);
    rst_n = !(cycle < 10 || (cycle >= 1500 && cycle < 1504));
    if (cycle < 10) in_valid = 1'b0;
    else if (cycle < 700) in_valid = chance(40);
    else if (cycle < 1200) in_valid = 1'b1;
    else in_valid = chance(80);
    pick_vector();
    in_payload = PAYLOAD_W'(random64());
  endtask

  function automatic logic [RESULT_W-1:0] care();
    return out_valid ? '1 : CONTROL;
  endfunction
`endif

endmodule
