// Sums of the descriptor's response datapath, netlist against RTL
`timescale 1ns / 1ps
module tb_desc_acc_sum_gate;
  localparam int POS_W = 5;
  localparam int CONTRIB_W = 26;
  localparam int SUM_W = 32;
  localparam int SLOTS = 4;
  localparam int GRID = 24;
  localparam int STIM_W = 3 + 2 * SLOTS * CONTRIB_W + 4 * SLOTS + 4;
  localparam int RESULT_W = 4 * SUM_W + 1;
  localparam int CYCLES = 4000;
  localparam logic [RESULT_W-1:0] CONTROL = {{(4 * SUM_W) {1'b0}}, 1'b1};
  localparam logic [RESULT_W-1:0] VALID = CONTROL;
  localparam int NUM_FIELDS = 2;

  logic                       clk;
  logic                       rst_n;
  logic                       in_valid;
  logic                       in_last;
  logic [SLOTS*CONTRIB_W-1:0] in_x;
  logic [SLOTS*CONTRIB_W-1:0] in_y;
  logic [SLOTS-1:0]           in_active;
  logic [SLOTS-1:0]           in_row_high;
  logic [SLOTS-1:0]           in_col_high;
  logic [SLOTS-1:0]           in_first;
  logic [3:0]                 read_region;
  logic [4*SUM_W-1:0]         read_sums;
  logic                       last_add;

  bs_desc_acc_sum dut (
      .clk        (clk),
      .in_valid   (in_valid),
      .in_last    (in_last),
      .in_x       (in_x),
      .in_y       (in_y),
      .in_active  (in_active),
      .in_row_high(in_row_high),
      .in_col_high(in_col_high),
      .in_first   (in_first),
      .read_region(read_region),
      .read_sums  (read_sums),
      .last_add   (last_add)
  );

`define BS_GATE_BENCH "tb_desc_acc_sum_gate"
`define BS_GATE_INPUTS {rst_n, in_valid, in_last, in_x, in_y, in_active, in_row_high, \
    in_col_high, in_first, read_region}
`define BS_GATE_OUTPUTS {read_sums, last_add}

  function automatic string field_name(input int field);
    return field == 0 ? "read_sums" : "last_add";
  endfunction

  function automatic int field_width(input int field);
    return field == 0 ? 4 * SUM_W : 1;
  endfunction

`include "bs_gate_vec.svh"

`ifdef BS_GATE_RTL
  initial begin
    if (CONTRIB_W != bs_desc_pkg::DESC_CONTRIB_W || SUM_W != bs_pkg::DESC_SUM_W
        || POS_W != bs_desc_pkg::DESC_POS_W || GRID != bs_desc_pkg::DESC_GRID) begin
      $fatal(1, "widths differ from bs_pkg and bs_desc_pkg");
    end
  end

  // The sums have no reset, so a subregion's sums are compared once its first sample
  // has loaded them. loaded[slot][region] follows the inputs as they are applied.
  logic [SLOTS-1:0][3:0] loaded = '0;

  int kind = 0;

  function automatic logic [CONTRIB_W-1:0] pick_contrib();
    case (kind)
      0: return chance(80) ? '0 : CONTRIB_W'(random64());
      1: return chance(50) ? {1'b0, {(CONTRIB_W - 1) {1'b1}}} : {1'b1, {(CONTRIB_W - 1) {1'b0}}};
      2: return CONTRIB_W'(signed'(12'(random64())));
      3: return CONTRIB_W'(signed'(20'(random64())));
      default: return CONTRIB_W'(random64());
    endcase
  endfunction

  // Slot flags of one sample as the product half forms them from its row and column
  task automatic set_flags(input int row, input int col);
    bs_desc_pkg::desc_axis_t row_axis;
    bs_desc_pkg::desc_axis_t col_axis;
    row_axis = bs_desc_pkg::desc_axis(POS_W'(row));
    col_axis = bs_desc_pkg::desc_axis(POS_W'(col));
    for (int s = 0; s < SLOTS; s++) begin
      in_active[s] = (s[1] ? row_axis.odd_active : row_axis.even_active)
          && (s[0] ? col_axis.odd_active : col_axis.even_active);
      in_row_high[s] = s[1] ? row_axis.odd_high : row_axis.even_high;
      in_col_high[s] = s[0] ? col_axis.odd_high : col_axis.even_high;
      in_first[s] = (s[1] ? row_axis.odd_first : row_axis.even_first)
          && (s[0] ? col_axis.odd_first : col_axis.even_first);
    end
    in_last = row == GRID - 1 && col == GRID - 1;
  endtask

  // Points of 576 contributions in raster order with the flags of their positions, in
  // every cycle or with gaps, some cut short. In one point of four a tenth of the
  // samples carry random flags instead. The readout address moves in every cycle, and
  // walks the 16 subregions after a point.
  int row = -1;
  int col = 0;
  int stop_at = 0;
  int count = 0;
  int gap = 0;
  int gap_percent = 0;
  int random_flags = 0;

  task automatic drive(input int cycle);
    rst_n = !(cycle < 10 || (cycle >= 1900 && cycle < 1903));
    in_valid = 1'b0;
    in_x = {SLOTS{CONTRIB_W'(random64())}};
    in_y = {SLOTS{CONTRIB_W'(random64())}};
    {in_active, in_row_high, in_col_high, in_first} = 16'(random64());
    in_last = chance(50);
    read_region = row < 0 ? 4'(read_region + 1) : 4'(random64());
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
      random_flags = chance(25) ? 10 : 0;
    end
    if (chance(gap_percent)) return;
    in_valid = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      in_x[s*CONTRIB_W+:CONTRIB_W] = pick_contrib();
      in_y[s*CONTRIB_W+:CONTRIB_W] = pick_contrib();
    end
    if (!chance(random_flags)) set_flags(row, col);
    for (int s = 0; s < SLOTS; s++) begin
      if (in_active[s] && in_first[s]) loaded[s][{in_row_high[s], in_col_high[s]}] = 1'b1;
    end
    count++;
    col++;
    if (col == GRID) begin
      col = 0;
      row++;
    end
    if (count == stop_at) begin
      row = -1;
      gap = 16 + int'(random64() % 12);
    end
  endtask

  // Subregion (i, j) = (read_region / 4, read_region mod 4) sits in slot {i, j} mod 2 at
  // region {i, j} / 2
  function automatic logic [RESULT_W-1:0] care();
    logic [1:0] slot;
    logic [1:0] region;
    slot = {read_region[2], read_region[0]};
    region = {read_region[3], read_region[1]};
    return loaded[slot][region] ? '1 : CONTROL;
  endfunction
`endif

endmodule
