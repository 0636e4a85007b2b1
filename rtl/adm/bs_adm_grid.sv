// Grid cell bounds, cell cap and scaled row counts of one frame, derived at its start.
// Three serial dividers run side by side, then the bounds floor(i * size / cells) are
// built by adding the quotient and carrying the remainder, one bound per cycle.
module bs_adm_grid
  import bs_pkg::*;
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

  localparam int CELLS_W = 2 * GRID_W - 1;
  localparam int IDX_W = $clog2(MAX_CELLS);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_DIVIDE,
    ST_BOUNDS
  } state_e;

  state_e state;
  logic [GRID_W-1:0] cells_x;
  logic [GRID_W-1:0] cells_y;
  logic [CELLS_W-1:0] cells;
  logic [POS_W-1:0] width_q;
  logic [POS_W-1:0] height_q;
  logic [PTS_W-1:0] max_pts_q;
  logic [IDX_W-1:0] index;
  logic start_q;

  logic col_busy;
  logic row_busy;
  logic cap_busy;
  logic [POS_W-1:0] col_quot;
  logic [POS_W-1:0] row_quot;
  logic [GRID_W-1:0] col_rem;
  logic [GRID_W-1:0] row_rem;
  logic [CAP_W-1:0] cap_quot;
  /* verilator lint_off UNUSEDSIGNAL */
  // The cap needs only the quotient
  logic [CELLS_W-1:0] cap_rem;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [BOUND_W-1:0] col_acc;
  logic [BOUND_W-1:0] row_acc;
  logic [GRID_W:0] col_carry;
  logic [GRID_W:0] row_carry;
  logic [GRID_W:0] col_carry_sum;
  logic [GRID_W:0] row_carry_sum;
  logic col_step;
  logic row_step;

  // Effective grid, 0 read as 1 and above 16 as 16
  function automatic logic [GRID_W-1:0] grid_limit(input logic [GRID_W-1:0] value);
    if (value == '0) begin
      return GRID_W'(1);
    end else if (value > GRID_W'(MAX_CELLS)) begin
      return GRID_W'(MAX_CELLS);
    end
    return value;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cells_x <= GRID_W'(1);
      cells_y <= GRID_W'(1);
      cells <= CELLS_W'(1);
      width_q <= '0;
      height_q <= '0;
      max_pts_q <= '0;
      start_q <= 1'b0;
    end else begin
      start_q <= start;
      if (start) begin
        cells_x <= grid_limit(grid_x);
        cells_y <= grid_limit(grid_y);
        cells <= CELLS_W'(grid_limit(grid_x)) * CELLS_W'(grid_limit(grid_y));
        width_q <= width;
        height_q <= height;
        max_pts_q <= max_pts;
      end
    end
  end

  // Dividers start one cycle after the grid is latched
  bs_adm_div #(
      .NUM_W(POS_W),
      .DEN_W(GRID_W)
  ) u_col_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start_q),
      .numerator  (width_q),
      .denominator(cells_x),
      .busy       (col_busy),
      .quotient   (col_quot),
      .remainder  (col_rem)
  );

  bs_adm_div #(
      .NUM_W(POS_W),
      .DEN_W(GRID_W)
  ) u_row_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start_q),
      .numerator  (height_q),
      .denominator(cells_y),
      .busy       (row_busy),
      .quotient   (row_quot),
      .remainder  (row_rem)
  );

  bs_adm_div #(
      .NUM_W(CAP_W),
      .DEN_W(CELLS_W)
  ) u_cap_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start_q),
      .numerator  (CAP_W'(max_pts_q) + CAP_W'(cells) - CAP_W'(1)),
      .denominator(cells),
      .busy       (cap_busy),
      .quotient   (cap_quot),
      .remainder  (cap_rem)
  );

  // Bound i = bound i-1 + quotient, plus one when the remainders carry past the grid size
  assign col_carry_sum = col_carry + {1'b0, col_rem};
  assign row_carry_sum = row_carry + {1'b0, row_rem};
  assign col_step = col_carry_sum >= {1'b0, cells_x};
  assign row_step = row_carry_sum >= {1'b0, cells_y};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      index <= '0;
      col_acc <= '0;
      row_acc <= '0;
      col_carry <= '0;
      row_carry <= '0;
      col_bound <= '1;
      row_bound <= '1;
      cell_cap <= '0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_DIVIDE;
          end
        end
        ST_DIVIDE: begin
          if (!start_q && !col_busy && !row_busy && !cap_busy) begin
            state <= ST_BOUNDS;
            index <= IDX_W'(1);
            col_acc <= '0;
            row_acc <= '0;
            col_carry <= '0;
            row_carry <= '0;
            cell_cap <= cap_quot;
          end
        end
        ST_BOUNDS: begin
          col_acc <= col_acc + BOUND_W'(col_quot) + BOUND_W'(col_step);
          row_acc <= row_acc + BOUND_W'(row_quot) + BOUND_W'(row_step);
          col_carry <= col_step ? col_carry_sum - {1'b0, cells_x} : col_carry_sum;
          row_carry <= row_step ? row_carry_sum - {1'b0, cells_y} : row_carry_sum;
          col_bound[index] <= (GRID_W'(index) < cells_x) ?
              col_acc + BOUND_W'(col_quot) + BOUND_W'(col_step) : '1;
          row_bound[index] <= (GRID_W'(index) < cells_y) ?
              row_acc + BOUND_W'(row_quot) + BOUND_W'(row_step) : '1;
          index <= index + 1'b1;
          if (index == IDX_W'(MAX_CELLS - 1)) begin
            state <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
      if (start) begin
        state <= ST_DIVIDE;
      end
    end
  end

  assign busy = (state != ST_IDLE) || start;

  // Scaled rows per frame: ceil(height / s0) by shift or by a rounded-up reciprocal
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nrows <= '0;
    end else if (start_q) begin
      nrows[0] <= POS_W'(((POS_W + 1)'(height_q) + (POS_W + 1)'(1)) >> 1);
      nrows[1] <= POS_W'(((POS_W + 15)'(height_q) + (POS_W + 15)'(2)) * (POS_W + 15)'(21846) >> 16);
      nrows[2] <= POS_W'(((POS_W + 1)'(height_q) + (POS_W + 1)'(3)) >> 2);
      nrows[3] <= POS_W'(((POS_W + 15)'(height_q) + (POS_W + 15)'(4)) * (POS_W + 15)'(13108) >> 16);
    end
  end

endmodule
