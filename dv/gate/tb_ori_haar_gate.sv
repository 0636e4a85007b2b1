// Haar stage of the orientation unit, netlist against RTL
`timescale 1ns / 1ps
module tb_ori_haar_gate;
  localparam int LAT_W = 41;
  localparam int GAUSS_W = 16;
  localparam int LATTICE = 15;
  localparam int STIM_W = 4 + LAT_W;
  localparam int RESULT_W = 3 + 2 * LAT_W + GAUSS_W;
  localparam int CYCLES = 3000;
  localparam logic [RESULT_W-1:0] CONTROL = {3'b100, {(2 * LAT_W + GAUSS_W) {1'b0}}};
  localparam logic [RESULT_W-1:0] VALID = {3'b100, {(2 * LAT_W + GAUSS_W) {1'b0}}};
  localparam int NUM_FIELDS = 6;

  logic                      clk;
  logic                      rst_n;
  logic                      start;
  logic                      in_valid;
  logic                      in_last;
  logic        [  LAT_W-1:0] in_value;
  logic                      out_valid;
  logic                      out_sample;
  logic                      out_last;
  logic signed [  LAT_W-1:0] out_hx;
  logic signed [  LAT_W-1:0] out_hy;
  logic        [GAUSS_W-1:0] out_gauss;

  bs_ori_haar dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .in_valid  (in_valid),
      .in_last   (in_last),
      .in_value  (in_value),
      .out_valid (out_valid),
      .out_sample(out_sample),
      .out_last  (out_last),
      .out_hx    (out_hx),
      .out_hy    (out_hy),
      .out_gauss (out_gauss)
  );

`define BS_GATE_BENCH "tb_ori_haar_gate"
`define BS_GATE_INPUTS {rst_n, start, in_valid, in_last, in_value}
`define BS_GATE_OUTPUTS {out_valid, out_sample, out_last, out_hx, out_hy, out_gauss}

  function automatic string field_name(input int field);
    case (field)
      0: return "out_valid";
      1: return "out_sample";
      2: return "out_last";
      3: return "out_hx";
      4: return "out_hy";
      default: return "out_gauss";
    endcase
  endfunction

  function automatic int field_width(input int field);
    case (field)
      0, 1, 2: return 1;
      3, 4: return LAT_W;
      default: return GAUSS_W;
    endcase
  endfunction

`include "bs_gate_vec.svh"

`ifdef BS_GATE_RTL
  initial begin
    if (LAT_W != bs_ori_pkg::LAT_W || GAUSS_W != bs_ori_pkg::GAUSS_W
        || LATTICE != bs_ori_pkg::LATTICE) begin
      $fatal(1, "widths differ from bs_ori_pkg");
    end
  end

  int sent = -1;
  int gap_percent = 0;

  // Lattices of 225 values, back to back or with gaps, with a start pulse before each and
  // a reset in the middle of the fifth
  task automatic drive(input int cycle);
    rst_n = !(cycle < 10 || (cycle >= 1300 && cycle < 1303));
    start = 1'b0;
    in_valid = 1'b0;
    in_last = 1'b0;
    if (!rst_n) begin
      sent = -1;
      return;
    end
    if (sent < 0) begin
      start = 1'b1;
      sent = 0;
      gap_percent = chance(50) ? 0 : int'(random64() % 60);
    end else if (!chance(gap_percent)) begin
      in_valid = 1'b1;
      in_value = chance(5) ? '1 : LAT_W'(random64());
      sent++;
      if (sent == LATTICE * LATTICE) begin
        in_last = 1'b1;
        sent = chance(70) ? -1 : -1 - int'(random64() % 30);
      end
    end
    if (sent < -1) sent++;
  endtask

  // The flags and the weight matter with out_valid, the responses only for a sample,
  // because the row delay is not written before the fifth lattice row
  function automatic logic [RESULT_W-1:0] care();
    if (!out_valid) return CONTROL;
    return {3'b111, {(2 * LAT_W) {out_sample}}, {GAUSS_W{1'b1}}};
  endfunction
`endif

endmodule
