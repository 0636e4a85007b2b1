// Normalization and record assembly of one engine, netlist against RTL
`timescale 1ns / 1ps
module tb_norm_gate;
  localparam int SUM_W = 32;
  localparam int POINT_W = 169;
  localparam int SLOT_W = 2;
  localparam int ANGLE_W = 16;
  localparam int BEAT_W = 4;
  localparam int DATA_W = 128;
  localparam int STIM_W = 3 + 4 + 4 * SUM_W + POINT_W + SLOT_W + ANGLE_W;
  localparam int RESULT_W = 1 + BEAT_W + DATA_W + 2 + 2 + 2 + SLOT_W + 1;
  localparam int CYCLES = 3000;
  localparam logic [RESULT_W-1:0] CONTROL = {1'b1, {(RESULT_W - 2) {1'b0}}, 1'b1};
  localparam logic [RESULT_W-1:0] VALID = {1'b1, {(RESULT_W - 1) {1'b0}}};
  localparam int NUM_FIELDS = 8;

  logic                    clk;
  logic                    rst_n;
  logic                    vec_valid;
  logic [             3:0] vec_beat;
  logic [     4*SUM_W-1:0] vec_sums;
  logic [     POINT_W-1:0] vec_point;
  logic [      SLOT_W-1:0] vec_slot;
  logic                    vec_upright;
  logic [     ANGLE_W-1:0] vec_angle;
  logic                    rec_valid;
  logic [      BEAT_W-1:0] rec_beat;
  logic [      DATA_W-1:0] rec_data;
  logic [             1:0] rec_stream;
  logic [             1:0] rec_frame;
  logic [             1:0] rec_epoch;
  logic [      SLOT_W-1:0] rec_slot;
  logic                    busy;

`ifdef BS_GATE_RTL
  bs_norm_flat dut (
`else
  bs_norm dut (
`endif
      .clk           (clk),
      .rst_n         (rst_n),
      .\vec.valid    (vec_valid),
      .\vec.beat     (vec_beat),
      .\vec.sums     (vec_sums),
      .\vec.point    (vec_point),
      .\vec.slot     (vec_slot),
      .\vec.upright  (vec_upright),
      .\vec.angle    (vec_angle),
      .\rec.valid    (rec_valid),
      .\rec.beat     (rec_beat),
      .\rec.data     (rec_data),
      .\rec.stream   (rec_stream),
      .\rec.frame    (rec_frame),
      .\rec.epoch    (rec_epoch),
      .\rec.slot     (rec_slot),
      .busy          (busy)
  );

`define BS_GATE_BENCH "tb_norm_gate"
`define BS_GATE_INPUTS {rst_n, vec_valid, vec_upright, vec_beat, vec_sums, vec_point, \
    vec_slot, vec_angle}
`define BS_GATE_OUTPUTS {rec_valid, rec_beat, rec_data, rec_stream, rec_frame, rec_epoch, \
    rec_slot, busy}

  function automatic string field_name(input int field);
    case (field)
      0: return "rec.valid";
      1: return "rec.beat";
      2: return "rec.data";
      3: return "rec.stream";
      4: return "rec.frame";
      5: return "rec.epoch";
      6: return "rec.slot";
      default: return "busy";
    endcase
  endfunction

  function automatic int field_width(input int field);
    case (field)
      0, 7: return 1;
      1: return BEAT_W;
      2: return DATA_W;
      default: return 2;
    endcase
  endfunction

`include "bs_gate_vec.svh"

`ifdef BS_GATE_RTL
  initial begin
    if (POINT_W != $bits(bs_pkg::bs_point_t) || SUM_W != bs_pkg::DESC_SUM_W
        || DATA_W != bs_pkg::AXI_DATA_W || BEAT_W != bs_pkg::BEAT_W) begin
      $fatal(1, "widths differ from bs_pkg");
    end
  end

  // Descriptors of 16 beats, sent whenever the unit is not busy, back to back or with
  // gaps inside and between them. The sums are random at several magnitudes, all zero,
  // or at the extremes of their width.
  int beat = -1;
  int gap = 0;
  int gap_percent = 0;
  int kind = 0;

  function automatic logic [SUM_W-1:0] pick_sum();
    case (kind)
      0: return '0;
      1: return chance(50) ? {1'b0, {(SUM_W - 1) {1'b1}}} : {1'b1, {(SUM_W - 1) {1'b0}}};
      2: return SUM_W'(signed'(4'(random64())));
      3: return chance(90) ? '0 : SUM_W'(random64());
      4: return SUM_W'(signed'(20'(random64())));
      default: return SUM_W'(random64());
    endcase
  endfunction

  task automatic drive(input int cycle);
    rst_n = !(cycle < 10 || (cycle >= 1500 && cycle < 1503));
    vec_valid = 1'b0;
    if (!rst_n) begin
      beat = -1;
      return;
    end
    if (beat < 0) begin
      if (busy) return;
      if (gap > 0) begin
        gap--;
        return;
      end
      beat = 0;
      kind = int'(random64() % 8);
      gap_percent = chance(50) ? 0 : 30;
      vec_point = POINT_W'({random64(), random64(), random64()});
      vec_slot = SLOT_W'(random64());
      vec_upright = chance(50);
      vec_angle = ANGLE_W'(random64());
    end
    if (chance(gap_percent)) return;
    vec_valid = 1'b1;
    vec_beat = 4'(beat);
    for (int k = 0; k < 4; k++) vec_sums[k*SUM_W+:SUM_W] = pick_sum();
    beat++;
    if (beat == 16) begin
      beat = -1;
      gap = chance(50) ? 0 : int'(random64() % 10);
    end
  endtask

  function automatic logic [RESULT_W-1:0] care();
    return rec_valid ? '1 : CONTROL;
  endfunction
`endif

endmodule
