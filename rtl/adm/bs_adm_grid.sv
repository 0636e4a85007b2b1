// Grid cell bounds, cell cap and scaled row counts of a new epoch's bank, derived when its
// start token enters the admission pipeline. Every quotient by a grid size is a product
// with a table reciprocal, on one shared multiplier. The bounds floor(i * size / cells) are
// then built two per cycle by odd and even accumulators, and the cell cap is
// ceil(ceil(max_pts / gx) / gy), which equals ceil(max_pts / (gx * gy)).
module bs_adm_grid
  import bs_pkg::*;
  import bs_adm_pkg::*;
#(
    localparam int MAX_CELLS = 16,
    localparam int BOUND_W = POS_W + 1,
    localparam int CAP_W = PTS_W + 1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               start,
    input  logic [     POS_W-1:0]              width,
    input  logic [     POS_W-1:0]              height,
    input  logic [    GRID_W-1:0]              grid_x,
    input  logic [    GRID_W-1:0]              grid_y,
    input  logic [     PTS_W-1:0]              max_pts,
    output logic                               busy,
    output logic [ MAX_CELLS-1:1][BOUND_W-1:0] col_bound,
    output logic [ MAX_CELLS-1:1][BOUND_W-1:0] row_bound,
    output logic [     CAP_W-1:0]              cell_cap,
    output logic [NUM_SCALES-1:0][  POS_W-1:0] nrows
);

  localparam int RECIP_SHIFT = 21;
  localparam int RECIP_W = RECIP_SHIFT + 1;
  localparam int NUM_W = PTS_W + 1;
  localparam int PROD_W = NUM_W + RECIP_W;
  localparam int ACC_W = POS_W + RECIP_SHIFT;
  localparam int STEP_W = $clog2(ADM_DERIVE_CYCLES + 1);
  localparam int IDX_W = $clog2(MAX_CELLS);

  // Steps of the derivation, counted from 1 in the cycle after start
  localparam int STEP_COL = 2;
  localparam int STEP_ROW = 3;
  localparam int STEP_CAP_SUM = 4;
  localparam int STEP_ROWS = 4;
  localparam int STEP_CAP = 6;

  // The stall ends with the last pair of row bounds
  if (STEP_ROW + MAX_CELLS / 2 - 1 != ADM_DERIVE_CYCLES) begin : g_step_check
    $error("ADM_DERIVE_CYCLES does not match the last row bound step");
  end

  logic [STEP_W-1:0] step;
  logic [GRID_W-1:0] cells_x;
  logic [GRID_W-1:0] cells_y;
  logic [GRID_W-1:0] cells_x_less;
  logic [GRID_W-1:0] cells_y_less;
  logic [RECIP_W-1:0] recip_x;
  logic [RECIP_W-1:0] recip_y;
  logic [POS_W-1:0] width_q;
  logic [POS_W-1:0] height_q;
  logic [PTS_W-1:0] max_pts_q;
  logic [NUM_W-1:0] cap_num;
  logic [POS_W:0] height_3;
  logic [POS_W:0] height_5;

  logic [NUM_W-1:0] mul_a;
  logic [RECIP_W-1:0] mul_b;
  logic [PROD_W-1:0] prod;
  logic [NUM_W-1:0] quot;

  logic [ACC_W-1:0] col_odd, col_even, col_step;
  logic [ACC_W-1:0] row_odd, row_even, row_step;
  logic [IDX_W-1:0] col_index;
  logic [IDX_W-1:0] row_index;
  logic [MAX_CELLS:1][BOUND_W-1:0] col_fill;
  logic [MAX_CELLS:1][BOUND_W-1:0] row_fill;
  logic [1:0][BOUND_W-1:0] col_pair;
  logic [1:0][BOUND_W-1:0] row_pair;
  logic col_run;
  logic row_run;

  // ceil(2^21 / n) for the effective grid size n, 0 read as 1 and above 16 as 16. The
  // product with any numerator below 2^17 shifted right by 21 is the exact floor quotient.
  function automatic logic [RECIP_W-1:0] grid_recip(input logic [GRID_W-1:0] value);
    case (value)
      5'd0, 5'd1: return 22'd2097152;
      5'd2: return 22'd1048576;
      5'd3: return 22'd699051;
      5'd4: return 22'd524288;
      5'd5: return 22'd419431;
      5'd6: return 22'd349526;
      5'd7: return 22'd299594;
      5'd8: return 22'd262144;
      5'd9: return 22'd233017;
      5'd10: return 22'd209716;
      5'd11: return 22'd190651;
      5'd12: return 22'd174763;
      5'd13: return 22'd161320;
      5'd14: return 22'd149797;
      5'd15: return 22'd139811;
      default: return 22'd131072;
    endcase
  endfunction

  function automatic logic [GRID_W-1:0] grid_limit(input logic [GRID_W-1:0] value);
    if (value == '0) begin
      return GRID_W'(1);
    end else if (value > GRID_W'(MAX_CELLS)) begin
      return GRID_W'(MAX_CELLS);
    end
    return value;
  endfunction

  // Effective grid size less one, kept so that later steps need a single add or compare
  function automatic logic [GRID_W-1:0] grid_limit_less(input logic [GRID_W-1:0] value);
    if (value == '0) begin
      return '0;
    end else if (value > GRID_W'(MAX_CELLS)) begin
      return GRID_W'(MAX_CELLS - 1);
    end
    return value - 1'b1;
  endfunction

  // Step counter and bank fields
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= '0;
      cells_x <= GRID_W'(1);
      cells_y <= GRID_W'(1);
      cells_x_less <= '0;
      cells_y_less <= '0;
      recip_x <= grid_recip(GRID_W'(1));
      recip_y <= grid_recip(GRID_W'(1));
      width_q <= '0;
      height_q <= '0;
      max_pts_q <= '0;
    end else begin
      if (start) begin
        step <= STEP_W'(1);
      end else if (step == STEP_W'(ADM_DERIVE_CYCLES)) begin
        step <= '0;
      end else if (step != '0) begin
        step <= step + 1'b1;
      end
      if (start) begin
        cells_x <= grid_limit(grid_x);
        cells_y <= grid_limit(grid_y);
        cells_x_less <= grid_limit_less(grid_x);
        cells_y_less <= grid_limit_less(grid_y);
        recip_x <= grid_recip(grid_x);
        recip_y <= grid_recip(grid_y);
        width_q <= width;
        height_q <= height;
        max_pts_q <= max_pts;
      end
    end
  end

  assign busy = step != '0;

  // Shared multiplier: column step, row step, then the two cap quotients
  always_comb begin
    case (step)
      STEP_W'(1): begin
        mul_a = NUM_W'(width_q);
        mul_b = recip_x;
      end
      STEP_W'(2): begin
        mul_a = NUM_W'(height_q);
        mul_b = recip_y;
      end
      STEP_W'(3): begin
        mul_a = cap_num;
        mul_b = recip_x;
      end
      default: begin
        mul_a = cap_num;
        mul_b = recip_y;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    prod <= PROD_W'(mul_a) * PROD_W'(mul_b);
  end

  assign quot = prod[RECIP_SHIFT+:NUM_W];

  always_ff @(posedge clk) begin
    if (step == STEP_W'(1)) begin
      cap_num  <= NUM_W'(max_pts_q) + NUM_W'(cells_x_less);
      height_3 <= (POS_W + 1)'(height_q) + (POS_W + 1)'(2);
      height_5 <= (POS_W + 1)'(height_q) + (POS_W + 1)'(4);
    end else if (step == STEP_W'(STEP_CAP_SUM)) begin
      cap_num <= quot + NUM_W'(cells_y_less);
    end
  end

  // Cap and row counts change only once the start token has reached the decision stage,
  // because candidates of the previous frame are still decided with the old ones.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_cap <= '0;
      nrows <= '0;
    end else begin
      if (step == STEP_W'(STEP_CAP)) begin
        cell_cap <= CAP_W'(quot);
      end
      if (step == STEP_W'(STEP_ROWS)) begin
        nrows[0] <= POS_W'(((POS_W + 1)'(height_q) + (POS_W + 1)'(1)) >> 1);
        nrows[1] <= POS_W'(((POS_W + 15)'(height_3) * (POS_W + 15)'(21846)) >> 16);
        nrows[2] <= POS_W'(((POS_W + 1)'(height_q) + (POS_W + 1)'(3)) >> 2);
        nrows[3] <= POS_W'(((POS_W + 15)'(height_5) * (POS_W + 15)'(13108)) >> 16);
      end
    end
  end

  // Bounds, two per cycle into a shift register, so that pair (2k + 1, 2k + 2) lands in
  // its place after the last of the eight pairs. Bounds 1 and 2 come straight from the
  // product, then the odd and even accumulators hold 3P and 4P and each adds 2P a cycle.
  // Slot 16 only passes bound 16 on, which no grid uses.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      col_run   <= 1'b0;
      row_run   <= 1'b0;
      col_index <= '0;
      row_index <= '0;
      col_fill  <= '1;
      row_fill  <= '1;
    end else begin
      if (step == STEP_W'(STEP_COL)) begin
        col_run   <= 1'b1;
        col_index <= IDX_W'(3);
        col_fill  <= {col_pair, col_fill[MAX_CELLS:3]};
      end else if (col_run) begin
        col_index <= col_index + IDX_W'(2);
        col_fill  <= {col_pair, col_fill[MAX_CELLS:3]};
        if (col_index == IDX_W'(MAX_CELLS - 1)) begin
          col_run <= 1'b0;
        end
      end

      if (step == STEP_W'(STEP_ROW)) begin
        row_run   <= 1'b1;
        row_index <= IDX_W'(3);
        row_fill  <= {row_pair, row_fill[MAX_CELLS:3]};
      end else if (row_run) begin
        row_index <= row_index + IDX_W'(2);
        row_fill  <= {row_pair, row_fill[MAX_CELLS:3]};
        if (row_index == IDX_W'(MAX_CELLS - 1)) begin
          row_run <= 1'b0;
        end
      end
    end
  end

  // Next pair, even bound first. Bounds at or past the grid size never match.
  always_comb begin
    if (step == STEP_W'(STEP_COL)) begin
      col_pair[0] = (cells_x > GRID_W'(1)) ? BOUND_W'(prod >> RECIP_SHIFT) : '1;
      col_pair[1] = (cells_x > GRID_W'(2)) ? BOUND_W'(prod >> (RECIP_SHIFT - 1)) : '1;
    end else begin
      col_pair[0] = (GRID_W'(col_index) < cells_x) ? BOUND_W'(col_odd >> RECIP_SHIFT) : '1;
      col_pair[1] = (GRID_W'(col_index) < cells_x_less) ? BOUND_W'(col_even >> RECIP_SHIFT) : '1;
    end
    if (step == STEP_W'(STEP_ROW)) begin
      row_pair[0] = (cells_y > GRID_W'(1)) ? BOUND_W'(prod >> RECIP_SHIFT) : '1;
      row_pair[1] = (cells_y > GRID_W'(2)) ? BOUND_W'(prod >> (RECIP_SHIFT - 1)) : '1;
    end else begin
      row_pair[0] = (GRID_W'(row_index) < cells_y) ? BOUND_W'(row_odd >> RECIP_SHIFT) : '1;
      row_pair[1] = (GRID_W'(row_index) < cells_y_less) ? BOUND_W'(row_even >> RECIP_SHIFT) : '1;
    end
  end

  for (genvar i = 1; i < MAX_CELLS; i++) begin : g_bound
    assign col_bound[i] = col_fill[i];
    assign row_bound[i] = row_fill[i];
  end

  always_ff @(posedge clk) begin
    if (step == STEP_W'(STEP_COL)) begin
      col_step <= ACC_W'(prod) << 1;
      col_odd  <= ACC_W'(prod) + (ACC_W'(prod) << 1);
      col_even <= ACC_W'(prod) << 2;
    end else if (col_run) begin
      col_odd  <= col_odd + col_step;
      col_even <= col_even + col_step;
    end
    if (step == STEP_W'(STEP_ROW)) begin
      row_step <= ACC_W'(prod) << 1;
      row_odd  <= ACC_W'(prod) + (ACC_W'(prod) << 1);
      row_even <= ACC_W'(prod) << 2;
    end else if (row_run) begin
      row_odd  <= row_odd + row_step;
      row_even <= row_even + row_step;
    end
  end

endmodule
