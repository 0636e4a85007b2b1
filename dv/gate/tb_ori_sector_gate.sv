// Sector search of the orientation unit, netlist against RTL
`timescale 1ns / 1ps
module tb_ori_sector_gate;
  localparam int BIN_W = 6;
  localparam int NUM_BINS = 36;
  localparam int WRESP_W = 21;
  localparam int SUM_W = 27;
  localparam int SAMPLES = 109;
  localparam int STIM_W = 5 + BIN_W + 2 * WRESP_W;
  localparam int RESULT_W = 1 + 2 * SUM_W;
  localparam int CYCLES = 3000;
  localparam logic [RESULT_W-1:0] CONTROL = {1'b1, {(2 * SUM_W) {1'b0}}};
  localparam logic [RESULT_W-1:0] VALID = CONTROL;
  localparam int NUM_FIELDS = 3;

  logic                      clk;
  logic                      rst_n;
  logic                      clear;
  logic                      in_valid;
  logic                      in_sample;
  logic                      in_last;
  logic        [  BIN_W-1:0] in_bin;
  logic signed [WRESP_W-1:0] in_dx;
  logic signed [WRESP_W-1:0] in_dy;
  logic                      done;
  logic signed [  SUM_W-1:0] best_x;
  logic signed [  SUM_W-1:0] best_y;

  bs_ori_sector dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (in_valid),
      .in_sample(in_sample),
      .in_last  (in_last),
      .in_bin   (in_bin),
      .in_dx    (in_dx),
      .in_dy    (in_dy),
      .done     (done),
      .best_x   (best_x),
      .best_y   (best_y)
  );

`define BS_GATE_BENCH "tb_ori_sector_gate"
`define BS_GATE_INPUTS {rst_n, clear, in_valid, in_sample, in_last, in_bin, in_dx, in_dy}
`define BS_GATE_OUTPUTS {done, best_x, best_y}

  function automatic string field_name(input int field);
    case (field)
      0: return "done";
      1: return "best_x";
      default: return "best_y";
    endcase
  endfunction

  function automatic int field_width(input int field);
    return field == 0 ? 1 : SUM_W;
  endfunction

`include "bs_gate_vec.svh"

`ifdef BS_GATE_RTL
  initial begin
    if (BIN_W != bs_ori_pkg::BIN_W || NUM_BINS != bs_ori_pkg::NUM_BINS
        || WRESP_W != bs_ori_pkg::WRESP_W || SUM_W != bs_ori_pkg::SUM_W) begin
      $fatal(1, "widths differ from bs_ori_pkg");
    end
  end

  int sent = -1;
  int gap_percent = 0;
  bit sweeping = 1'b0;
  int favourite = 0;

  // Sets of 109 samples after a clear, with gaps or without, most of them in one bin
  // range so that one sector wins, some with the largest responses, and the next clear
  // once done has been seen. A reset comes in the middle of the sixth set.
  task automatic drive(input int cycle);
    rst_n = !(cycle < 10 || (cycle >= 1200 && cycle < 1203));
    clear = 1'b0;
    in_valid = 1'b0;
    in_last = 1'b0;
    if (!rst_n) begin
      sent = -1;
      sweeping = 1'b0;
      return;
    end
    if (done) sweeping = 1'b0;
    if (sweeping) return;
    if (sent < -1) begin
      sent++;
    end else if (sent == -1) begin
      clear = 1'b1;
      sent = 0;
      gap_percent = chance(50) ? 0 : int'(random64() % 50);
      favourite = int'(random64() % NUM_BINS);
    end else if (!chance(gap_percent)) begin
      in_valid = 1'b1;
      in_sample = !chance(10);
      in_bin = chance(60) ? BIN_W'((favourite + int'(random64() % 6)) % NUM_BINS)
                          : BIN_W'(random64() % NUM_BINS);
      if (chance(5)) begin
        in_dx = {1'b0, {(WRESP_W - 1) {1'b1}}};
        in_dy = {1'b1, {(WRESP_W - 1) {1'b0}}};
      end else begin
        in_dx = WRESP_W'(random64());
        in_dy = WRESP_W'(random64());
      end
      sent++;
      if (sent == SAMPLES) begin
        in_last = 1'b1;
        sweeping = 1'b1;
        sent = chance(60) ? -1 : -1 - int'(random64() % 20);
      end
    end
  endtask

  function automatic logic [RESULT_W-1:0] care();
    return done ? '1 : CONTROL;
  endfunction
`endif

endmodule
