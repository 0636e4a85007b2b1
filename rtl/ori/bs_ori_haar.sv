// Side-4 Haar responses from the interpolated lattice as it streams in row by row. We
// take the second differences along each row first, delay them by two and four lattice
// rows, and finish each response when its bottom-right lattice point arrives.
module bs_ori_haar
  import bs_ori_pkg::*;
  import bs_ori_tables_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic                      in_valid,
    input  logic                      in_last,
    input  logic        [  LAT_W-1:0] in_value,
    output logic                      out_valid,
    output logic                      out_sample,
    output logic                      out_last,
    output logic signed [  LAT_W-1:0] out_hx,
    output logic signed [  LAT_W-1:0] out_hy,
    output logic        [GAUSS_W-1:0] out_gauss
);

  // Row sums exist from lattice column 4 on, 11 per row
  localparam int ROW_SUMS = LATTICE - 2 * HAAR_HALF;
  localparam int ROW_DELAY = 2 * HAAR_HALF * ROW_SUMS;
  localparam int TAPS = 2 * HAAR_HALF;
  localparam int CENTRE = (LATTICE - 1) / 2 + HAAR_HALF;

  // Lattice position of the incoming value
  logic [LATTICE_IDX_W-1:0] row;
  logic [LATTICE_IDX_W-1:0] col;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      row <= '0;
      col <= '0;
    end else if (in_valid) begin
      if (col == LATTICE_IDX_W'(LATTICE - 1)) begin
        col <= '0;
        row <= row + 1'b1;
      end else begin
        col <= col + 1'b1;
      end
    end
  end

  // Earlier values of the current row
  logic [LAT_W-1:0] tap[TAPS];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      tap[0] <= in_value;
      for (int i = 1; i < TAPS; i++) begin
        tap[i] <= tap[i-1];
      end
    end
  end

  // Row differences
  logic                      row_valid;
  logic                      row_push;
  logic                      row_last;
  logic                      row_sample;
  logic        [  LAT_W-1:0] row_x;
  logic        [  LAT_W-1:0] row_y;
  logic        [GAUSS_W-1:0] row_gauss;
  logic signed [        9:0] offset_i;
  logic signed [        9:0] offset_j;
  logic        [        9:0] radius_sq;
  logic                      in_circle;

  assign offset_i  = 10'(col) - 10'(CENTRE);
  assign offset_j  = 10'(row) - 10'(CENTRE);
  assign radius_sq = 10'(offset_i * offset_i + offset_j * offset_j);
  assign in_circle = radius_sq < 10'(SAMPLE_RADIUS_SQ);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid <= 1'b0;
    end else begin
      row_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    row_push <= in_valid && (col >= LATTICE_IDX_W'(TAPS));
    row_sample <= (col >= LATTICE_IDX_W'(TAPS)) && (row >= LATTICE_IDX_W'(TAPS)) && in_circle;
    row_last <= in_last;
    row_x <= in_value - (tap[1] << 1) + tap[3];
    row_y <= in_value - tap[3];
    row_gauss <= in_circle ? GAUSS[radius_sq[5:0]] : '0;
  end

  // Four-row delay of the row differences
  logic [LAT_W-1:0] delay_x[ROW_DELAY];
  logic [LAT_W-1:0] delay_y[ROW_DELAY];

  always_ff @(posedge clk) begin
    if (row_valid && row_push) begin
      delay_x[0] <= row_x;
      delay_y[0] <= row_y;
      for (int i = 1; i < ROW_DELAY; i++) begin
        delay_x[i] <= delay_x[i-1];
        delay_y[i] <= delay_y[i-1];
      end
    end
  end

  // Responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= row_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_sample <= row_push && row_sample;
    out_last <= row_last;
    out_hx <= $signed(row_x - delay_x[ROW_DELAY-1]);
    out_hy <= $signed(row_y - (delay_y[ROW_DELAY/2-1] << 1) + delay_y[ROW_DELAY-1]);
    out_gauss <= row_gauss;
  end

endmodule
