// Products of the descriptor's response datapath, netlist against RTL
`timescale 1ns / 1ps
module tb_desc_acc_prod_gate;
  localparam int HAARI_W = 24;
  localparam int POS_W = 5;
  localparam int TRIG_W = 16;
  localparam int CONTRIB_W = 26;
  localparam int SLOTS = 4;
  localparam int GRID = 24;
  localparam int STIM_W = 2 + 2 * HAARI_W + 2 * POS_W + 2 * TRIG_W;
  localparam int RESULT_W = 2 + 2 * SLOTS * CONTRIB_W + 4 * SLOTS + 1;
  localparam int CYCLES = 4000;
  localparam logic [RESULT_W-1:0] CONTROL = {1'b1, {(RESULT_W - 2) {1'b0}}, 1'b1};
  localparam logic [RESULT_W-1:0] VALID = {1'b1, {(RESULT_W - 1) {1'b0}}};
  localparam int NUM_FIELDS = 9;

  logic                           clk;
  logic                           rst_n;
  logic                           in_valid;
  logic        [ 2*HAARI_W-1:0]   in_data;
  logic        [     POS_W-1:0]   in_row;
  logic        [     POS_W-1:0]   in_col;
  logic signed [    TRIG_W-1:0]   in_cos;
  logic signed [    TRIG_W-1:0]   in_sin;
  logic                           out_valid;
  logic                           out_last;
  logic [SLOTS*CONTRIB_W-1:0]     out_x;
  logic [SLOTS*CONTRIB_W-1:0]     out_y;
  logic [SLOTS-1:0]               out_active;
  logic [SLOTS-1:0]               out_row_high;
  logic [SLOTS-1:0]               out_col_high;
  logic [SLOTS-1:0]               out_first;
  logic                           busy;

  bs_desc_acc_prod dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_data     (in_data),
      .in_row      (in_row),
      .in_col      (in_col),
      .in_cos      (in_cos),
      .in_sin      (in_sin),
      .out_valid   (out_valid),
      .out_last    (out_last),
      .out_x       (out_x),
      .out_y       (out_y),
      .out_active  (out_active),
      .out_row_high(out_row_high),
      .out_col_high(out_col_high),
      .out_first   (out_first),
      .busy        (busy)
  );

`define BS_GATE_BENCH "tb_desc_acc_prod_gate"
`define BS_GATE_INPUTS {rst_n, in_valid, in_data, in_row, in_col, in_cos, in_sin}
`define BS_GATE_OUTPUTS {out_valid, out_last, out_x, out_y, out_active, out_row_high, \
    out_col_high, out_first, busy}

  function automatic string field_name(input int field);
    case (field)
      0: return "out_valid";
      1: return "out_last";
      2: return "out_x";
      3: return "out_y";
      4: return "out_active";
      5: return "out_row_high";
      6: return "out_col_high";
      7: return "out_first";
      default: return "busy";
    endcase
  endfunction

  function automatic int field_width(input int field);
    case (field)
      2, 3: return SLOTS * CONTRIB_W;
      4, 5, 6, 7: return SLOTS;
      default: return 1;
    endcase
  endfunction

`include "bs_gate_vec.svh"

`ifdef BS_GATE_RTL
  initial begin
    if (HAARI_W != bs_pkg::HAARI_W || TRIG_W != bs_pkg::TRIG_W
        || POS_W != bs_desc_pkg::DESC_POS_W || CONTRIB_W != bs_desc_pkg::DESC_CONTRIB_W
        || GRID != bs_desc_pkg::DESC_GRID) begin
      $fatal(1, "widths differ from bs_pkg and bs_desc_pkg");
    end
  end

  // Angles on the axes and diagonals (unit length 16384), else random
  task automatic pick_angle();
    case (int'(random64() % 7))
      0: begin in_cos = 16'sd16384; in_sin = 16'sd0; end
      1: begin in_cos = 16'sd0; in_sin = -16'sd16384; end
      2: begin in_cos = -16'sd16384; in_sin = 16'sd0; end
      3: begin in_cos = 16'sd11585; in_sin = 16'sd11585; end
      4: begin in_cos = -16'sd11585; in_sin = -16'sd11585; end
      default: begin
        in_cos = TRIG_W'(signed'(15'(random64())));
        in_sin = TRIG_W'(signed'(15'(random64())));
      end
    endcase
  endtask

  // One Haar value: zero, the extremes that saturate the rotation, or random at several
  // magnitudes
  int kind = 0;

  function automatic logic [HAARI_W-1:0] pick_haar();
    case (kind)
      0: return chance(80) ? '0 : HAARI_W'(random64());
      1: return chance(50) ? {1'b0, {(HAARI_W - 1) {1'b1}}} : {1'b1, {(HAARI_W - 1) {1'b0}}};
      2: return HAARI_W'(signed'(8'(random64())));
      3: return HAARI_W'(signed'(16'(random64())));
      default: return HAARI_W'(random64());
    endcase
  endfunction

  // Points of 576 samples in raster order, each with its own angle, in every cycle or
  // with gaps, some cut short as an aborted point would be. The data and position
  // inputs carry junk between samples.
  int row = -1;
  int col = 0;
  int stop_at = 0;
  int count = 0;
  int gap = 0;
  int gap_percent = 0;

  task automatic drive(input int cycle);
    rst_n = !(cycle < 10 || (cycle >= 1700 && cycle < 1703));
    in_valid = 1'b0;
    in_data = {HAARI_W'(random64()), HAARI_W'(random64())};
    in_row = POS_W'(random64());
    in_col = POS_W'(random64());
    if (!rst_n) begin
      row = -1;
      return;
    end
    if (row < 0) begin
      if (gap > 0) begin
        gap--;
        return;
      end
      row = 0;
      col = 0;
      count = 0;
      stop_at = chance(25) ? 20 + int'(random64() % 400) : GRID * GRID;
      kind = int'(random64() % 6);
      gap_percent = chance(50) ? 0 : 25;
      pick_angle();
    end
    if (chance(gap_percent)) return;
    in_valid = 1'b1;
    in_data = {pick_haar(), pick_haar()};
    in_row = POS_W'(row);
    in_col = POS_W'(col);
    count++;
    col++;
    if (col == GRID) begin
      col = 0;
      row++;
    end
    if (count == stop_at) begin
      row = -1;
      gap = chance(40) ? 0 : int'(random64() % 12);
    end
  endtask

  function automatic logic [RESULT_W-1:0] care();
    return out_valid ? '1 : CONTROL;
  endfunction
`endif

endmodule
