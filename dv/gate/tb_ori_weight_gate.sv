// Gaussian weighting stage of the orientation unit, netlist against RTL
`timescale 1ns / 1ps
module tb_ori_weight_gate;
  localparam int HRESP_W = 33;
  localparam int GAUSS_W = 16;
  localparam int WRESP_W = 21;
  localparam int STIM_W = 1 + 2 * HRESP_W + GAUSS_W;
  localparam int RESULT_W = 2 * WRESP_W;
  localparam int CYCLES = 2000;
  localparam logic [RESULT_W-1:0] CONTROL = '0;
  localparam logic [RESULT_W-1:0] VALID = '0;
  localparam int NUM_FIELDS = 2;

  logic                      clk;
  logic                      rst_n;
  logic signed [HRESP_W-1:0] hx;
  logic signed [HRESP_W-1:0] hy;
  logic        [GAUSS_W-1:0] gauss;
  logic signed [WRESP_W-1:0] dx;
  logic signed [WRESP_W-1:0] dy;

  bs_ori_weight dut (
      .clk  (clk),
      .hx   (hx),
      .hy   (hy),
      .gauss(gauss),
      .dx   (dx),
      .dy   (dy)
  );

`define BS_GATE_BENCH "tb_ori_weight_gate"
`define BS_GATE_INPUTS {rst_n, hx, hy, gauss}
`define BS_GATE_OUTPUTS {dx, dy}

  function automatic string field_name(input int field);
    return field == 0 ? "dx" : "dy";
  endfunction

  function automatic int field_width(input int field);
    return WRESP_W;
  endfunction

`include "bs_gate_vec.svh"

`ifdef BS_GATE_RTL
  initial begin
    if (HRESP_W != bs_ori_pkg::HRESP_W || GAUSS_W != bs_ori_pkg::GAUSS_W
        || WRESP_W != bs_ori_pkg::WRESP_W) begin
      $fatal(1, "widths differ from bs_ori_pkg");
    end
  end

  // Extremes of the signed responses and of the weight
  function automatic logic [HRESP_W-1:0] response(input int pick);
    case (pick)
      0: return {1'b0, {(HRESP_W - 1) {1'b1}}};
      1: return {1'b1, {(HRESP_W - 1) {1'b0}}};
      2: return '1;
      3: return '0;
      default: return HRESP_W'(random64());
    endcase
  endfunction

  task automatic drive(input int cycle);
    rst_n = cycle >= 10;
    hx = response(int'(random64() % 8));
    hy = response(int'(random64() % 8));
    gauss = chance(10) ? '1 : GAUSS_W'(random64());
  endtask

  // No reset and no valid: both stages are known once two inputs have passed
  function automatic logic [RESULT_W-1:0] care();
    return vec_cycle >= 3 ? '1 : '0;
  endfunction
`endif

endmodule
