// Distance pipeline of the matcher's compare engine, netlist against RTL
`timescale 1ns / 1ps
module tb_match_dist_gate;
  localparam int COORD_W = 16;
  localparam int DESC_W = 512;
  localparam int RING_IDX_W = 16;
  localparam int ENTRY_W = 573;
  localparam int LIM_W = 12;
  localparam int LIM_SQ_W = 23;
  localparam int DIST_W = 22;
  localparam int STIM_W = 3 + ENTRY_W + 2 * COORD_W + 1 + DESC_W + 1 + LIM_W + LIM_SQ_W;
  localparam int RESULT_W = 3 + DIST_W + RING_IDX_W;
  localparam int CYCLES = 4000;
  localparam logic [RESULT_W-1:0] CONTROL = {3'b111, {(DIST_W + RING_IDX_W) {1'b0}}};
  localparam logic [RESULT_W-1:0] VALID = CONTROL;
  localparam int NUM_FIELDS = 5;

  logic                  clk;
  logic                  rst_n;
  logic                  in_valid;
  logic                  in_last;
  logic [ ENTRY_W-1:0]   in_entry;
  logic [ COORD_W-1:0]   own_x;
  logic [ COORD_W-1:0]   own_y;
  logic                  own_sign;
  logic [  DESC_W-1:0]   own_desc;
  logic                  sign_en;
  logic [   LIM_W-1:0]   lim;
  logic [LIM_SQ_W-1:0]   lim_sq;
  logic                  out_valid;
  logic                  out_last;
  logic                  out_cand;
  logic [  DIST_W-1:0]   out_dist;
  logic [RING_IDX_W-1:0] out_idx;

  bs_match_dist dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_last  (in_last),
      .in_entry (in_entry),
      .own_x    (own_x),
      .own_y    (own_y),
      .own_sign (own_sign),
      .own_desc (own_desc),
      .sign_en  (sign_en),
      .lim      (lim),
      .lim_sq   (lim_sq),
      .out_valid(out_valid),
      .out_last (out_last),
      .out_cand (out_cand),
      .out_dist (out_dist),
      .out_idx  (out_idx)
  );

`define BS_GATE_BENCH "tb_match_dist_gate"
`define BS_GATE_INPUTS {rst_n, in_valid, in_last, in_entry, own_x, own_y, own_sign, \
    own_desc, sign_en, lim, lim_sq}
`define BS_GATE_OUTPUTS {out_valid, out_last, out_cand, out_dist, out_idx}

  function automatic string field_name(input int field);
    case (field)
      0: return "out_valid";
      1: return "out_last";
      2: return "out_cand";
      3: return "out_dist";
      default: return "out_idx";
    endcase
  endfunction

  function automatic int field_width(input int field);
    case (field)
      0, 1, 2: return 1;
      3: return DIST_W;
      default: return RING_IDX_W;
    endcase
  endfunction

`include "bs_gate_vec.svh"

`ifdef BS_GATE_RTL
  import bs_match_pkg::*;

  initial begin
    if (ENTRY_W != $bits(entry_row_t) || DESC_W != DESC8_W || LIM_SQ_W != 2 * LIM_W - 1
        || DIST_W != bs_pkg::MATCH_DIST_W) begin
      $fatal(1, "widths differ from bs_pkg and bs_match_pkg");
    end
  end

  // A query holds its keypoint and settings while its visits pass, as the walker gives
  // them. Entries lie around the query, inside and outside the radius on each axis, with
  // components near the query's, random, or at the int8 limits so that the distance
  // reaches its largest value.
  int query_left = 0;

  function automatic int pick(input int low, input int high);
    return low + int'(random64() % 64'(high - low + 1));
  endfunction

  function automatic logic [COORD_W-1:0] near(input logic [COORD_W-1:0] centre);
    return COORD_W'(int'(centre) + pick(-int'(lim) - 40, int'(lim) + 40));
  endfunction

  task automatic new_query();
    int radius;
    radius = chance(10) ? 128 : pick(1, 128);
    own_x = COORD_W'(random64());
    own_y = COORD_W'(random64());
    own_sign = chance(50);
    own_desc = DESC_W'(random_wide());
    if (chance(10)) begin
      for (int c = 0; c < 64; c++) own_desc[8*c+:8] = chance(50) ? 8'h7F : 8'h80;
    end
    sign_en = chance(50);
    lim = LIM_W'(radius << 4);
    lim_sq = LIM_SQ_W'((radius * radius) << 8);
    query_left = pick(1, 40);
  endtask

  task automatic drive(input int cycle);
    entry_row_t entry;
    rst_n = !(cycle < 10 || (cycle >= 2000 && cycle < 2003));
    entry = entry_row_t'(ENTRY_W'(random_wide()));
    in_valid = 1'b0;
    in_last = chance(3);
    if (cycle == 0) new_query();
    if (!rst_n) begin
      in_last = 1'b0;
      in_entry = entry;
      return;
    end

    if (query_left == 0) new_query();
    in_valid = chance(85);
    if (in_valid) begin
      query_left--;
      in_last = query_left == 0;
      entry.x = chance(80) ? near(own_x) : entry.x;
      entry.y = chance(80) ? near(own_y) : entry.y;
      entry.sign = chance(50) ? own_sign : entry.sign;
      for (int c = 0; c < 64; c++) begin
        if (own_desc[8*c+:8] == 8'h7F) entry.desc[8*c+:8] = 8'h80;
        else if (own_desc[8*c+:8] == 8'h80) entry.desc[8*c+:8] = 8'h7F;
        else if (chance(60)) entry.desc[8*c+:8] = own_desc[8*c+:8] + 8'(pick(-6, 6));
      end
    end
    in_entry = entry;
  endtask

  int candidates = 0;
  int visits = 0;

  always @(negedge clk) begin
    if (rst_n && out_valid) visits++;
    if (rst_n && out_cand) candidates++;
  end

  final $display("%0d visits, %0d candidates", visits, candidates);

  function automatic logic [RESULT_W-1:0] care();
    return {3'b111, {(DIST_W + RING_IDX_W) {out_valid}}};
  endfunction
`endif

endmodule
