// Descriptor and normalization constants shared by bs_desc, bs_norm and their checkers.
package bs_desc_pkg;
  import bs_pkg::*;
  import bs_desc_tab_pkg::*;

  // Sample grid
  localparam int DESC_GRID = 24;
  localparam int DESC_POS_W = 5;

  // Address stepping registers, 15 fraction bits per cell
  localparam int DESC_ACC_W = 28;
  localparam int DESC_ACC_SHIFT = 15 - SMP_FRAC_W;

  // Rotated Haar pair, weights and contributions
  localparam int DESC_AXIS_W_W = 12;
  localparam int DESC_WEIGHT_W = 16;
  localparam int DESC_HAAR_FRAC_W = HAARI_W - HAAR_W;
  localparam int DESC_ROT_FRAC_W = 8;
  localparam int DESC_ROT_DROP = 8;
  localparam int DESC_ROT_W = 25;
  localparam int DESC_ROT_SHIFT = DESC_HAAR_FRAC_W + TRIG_W - 2 - DESC_ROT_DROP - DESC_ROT_FRAC_W;
  localparam int DESC_CONTRIB_SHIFT = 15;
  localparam int DESC_CONTRIB_W = 26;

  // Cycles from accepting a point to its first read, and to its last
  localparam int DESC_SETUP_CYCLES = 5;
  localparam int DESC_LAST_READ = DESC_SETUP_CYCLES + DESC_GRID * DESC_GRID - 1;

  // Largest abs(cos) + abs(sin) in Q1.14 that keeps reads within SMP_RADIUS_Q
  localparam int DESC_TRIG_SUM_MAX = 23173;

  // Q1.14 one
  localparam logic signed [TRIG_W-1:0] DESC_ONE = 16'sd16384;

  // Axis lookup: the even and odd subregion a sample row or column falls in
  typedef struct packed {
    logic                     even_active;
    logic                     even_high;
    logic                     even_first;
    logic [DESC_AXIS_W_W-1:0] even_weight;
    logic                     odd_active;
    logic                     odd_high;
    logic                     odd_first;
    logic [DESC_AXIS_W_W-1:0] odd_weight;
  } desc_axis_t;

  function automatic desc_axis_t desc_axis(input logic [DESC_POS_W-1:0] pos);
    desc_axis_t axis;
    int p;
    p = int'(pos);
    axis = '0;
    if (p <= 8) begin
      axis.even_active = 1'b1;
      axis.even_first  = (p == 0);
      axis.even_weight = DESC_AXIS_W[0][p];
    end else if (p >= 10 && p <= 18) begin
      axis.even_active = 1'b1;
      axis.even_high   = 1'b1;
      axis.even_first  = (p == 10);
      axis.even_weight = DESC_AXIS_W[2][p-10];
    end
    if (p >= 5 && p <= 13) begin
      axis.odd_active = 1'b1;
      axis.odd_first  = (p == 5);
      axis.odd_weight = DESC_AXIS_W[1][p-5];
    end else if (p >= 15 && p <= 23) begin
      axis.odd_active = 1'b1;
      axis.odd_high   = 1'b1;
      axis.odd_first  = (p == 15);
      axis.odd_weight = DESC_AXIS_W[3][p-15];
    end
    return axis;
  endfunction

endpackage
