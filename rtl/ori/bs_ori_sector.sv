// Bin sums, the 36 sliding pi/3 sectors and the search for the largest squared sum.
// While samples arrive each one is added to its bin and, for bins 0 to 5, to the first
// sector. After the last one the bins rotate by one place per clock, so the sector sum
// slides by adding bin 6 and dropping bin 0, and each sector goes through a squarer into
// a running maximum. The first sector wins a tie. The maximum's compare takes two stages,
// so each magnitude is compared with the best of all but its predecessor and with the
// predecessor itself, and the predecessor's outcome picks between the two.
module bs_ori_sector
  import bs_ori_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      in_valid,
    input  logic                      in_sample,
    input  logic                      in_last,
    input  logic        [  BIN_W-1:0] in_bin,
    input  logic signed [WRESP_W-1:0] in_dx,
    input  logic signed [WRESP_W-1:0] in_dy,
    output logic                      done,
    output logic signed [  SUM_W-1:0] best_x,
    output logic signed [  SUM_W-1:0] best_y
);

  localparam int SPLIT = 13;
  localparam int HIGH_W = SUM_W - SPLIT;
  localparam int SQ_STAGES = 4;
  localparam int CMP_SPLIT = SQ_W / 2;
  // Term widths that reach the magnitude
  localparam int HIGH_PAIR_W = SQ_W - 2 * SPLIT;
  localparam int CROSS_PAIR_W = SQ_W - SPLIT - 1;

  // Bin and first-sector sums
  logic signed [SUM_W-1:0] bin_x    [NUM_BINS];
  logic signed [SUM_W-1:0] bin_y    [NUM_BINS];
  logic signed [SUM_W-1:0] sector_x;
  logic signed [SUM_W-1:0] sector_y;
  logic signed [SUM_W-1:0] add_x;
  logic signed [SUM_W-1:0] add_y;
  logic                    sliding;
  logic        [BIN_W-1:0] position;

  assign add_x = bin_x[in_bin] + SUM_W'(in_dx);
  assign add_y = bin_y[in_bin] + SUM_W'(in_dy);

  always_ff @(posedge clk) begin
    if (clear) begin
      for (int k = 0; k < NUM_BINS; k++) begin
        bin_x[k] <= '0;
        bin_y[k] <= '0;
      end
    end else if (sliding) begin
      for (int k = 0; k < NUM_BINS; k++) begin
        bin_x[k] <= bin_x[(k+1)%NUM_BINS];
        bin_y[k] <= bin_y[(k+1)%NUM_BINS];
      end
    end else if (in_valid && in_sample) begin
      bin_x[in_bin] <= add_x;
      bin_y[in_bin] <= add_y;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      sector_x <= '0;
      sector_y <= '0;
    end else if (sliding) begin
      sector_x <= sector_x + bin_x[SECTOR_BINS] - bin_x[0];
      sector_y <= sector_y + bin_y[SECTOR_BINS] - bin_y[0];
    end else if (in_valid && in_sample && (in_bin < BIN_W'(SECTOR_BINS))) begin
      sector_x <= sector_x + SUM_W'(in_dx);
      sector_y <= sector_y + SUM_W'(in_dy);
    end
  end

  // Sector walk
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sliding  <= 1'b0;
      position <= '0;
    end else if (sliding) begin
      if (position == BIN_W'(NUM_BINS - 1)) begin
        sliding <= 1'b0;
      end
      position <= position + 1'b1;
    end else if (in_valid && in_last) begin
      sliding  <= 1'b1;
      position <= '0;
    end
  end

  // Squared sums: s = high * 2**13 + low, s*s = high**2 * 2**26 + high*low * 2**14 + low**2
  logic                          sq_valid  [SQ_STAGES];
  logic                          sq_first  [SQ_STAGES];
  logic                          sq_last   [SQ_STAGES];
  logic signed [      SUM_W-1:0] sq_x      [SQ_STAGES];
  logic signed [      SUM_W-1:0] sq_y      [SQ_STAGES];
  logic        [HIGH_PAIR_W-1:0] x_high_sq;
  logic        [HIGH_PAIR_W-1:0] y_high_sq;
  logic signed [        SUM_W:0] x_cross;
  logic signed [        SUM_W:0] y_cross;
  logic        [    2*SPLIT-1:0] x_low_sq;
  logic        [    2*SPLIT-1:0] y_low_sq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SQ_STAGES; s++) begin
        sq_valid[s] <= 1'b0;
      end
    end else begin
      sq_valid[0] <= sliding;
      for (int s = 1; s < SQ_STAGES; s++) begin
        sq_valid[s] <= sq_valid[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    sq_first[0] <= (position == '0);
    sq_last[0] <= (position == BIN_W'(NUM_BINS - 1));
    sq_x[0] <= sector_x;
    sq_y[0] <= sector_y;
    for (int s = 1; s < SQ_STAGES; s++) begin
      sq_first[s] <= sq_first[s-1];
      sq_last[s] <= sq_last[s-1];
      sq_x[s] <= sq_x[s-1];
      sq_y[s] <= sq_y[s-1];
    end
  end

  // Halves of the sector sums, widened to the product widths
  logic signed [2*HIGH_W-1:0] x_high;
  logic signed [2*HIGH_W-1:0] y_high;
  logic signed [     SUM_W:0] x_high_wide;
  logic signed [     SUM_W:0] y_high_wide;
  logic signed [     SUM_W:0] x_low_wide;
  logic signed [     SUM_W:0] y_low_wide;
  logic        [ 2*SPLIT-1:0] x_low;
  logic        [ 2*SPLIT-1:0] y_low;

  assign x_high = (2 * HIGH_W)'($signed(sector_x[SUM_W-1:SPLIT]));
  assign y_high = (2 * HIGH_W)'($signed(sector_y[SUM_W-1:SPLIT]));
  assign x_high_wide = (SUM_W + 1)'($signed(sector_x[SUM_W-1:SPLIT]));
  assign y_high_wide = (SUM_W + 1)'($signed(sector_y[SUM_W-1:SPLIT]));
  assign x_low_wide = (SUM_W + 1)'(sector_x[SPLIT-1:0]);
  assign y_low_wide = (SUM_W + 1)'(sector_y[SPLIT-1:0]);
  assign x_low = (2 * SPLIT)'(sector_x[SPLIT-1:0]);
  assign y_low = (2 * SPLIT)'(sector_y[SPLIT-1:0]);

  always_ff @(posedge clk) begin
    x_high_sq <= HIGH_PAIR_W'(x_high * x_high);
    y_high_sq <= HIGH_PAIR_W'(y_high * y_high);
    x_cross   <= x_high_wide * x_low_wide;
    y_cross   <= y_high_wide * y_low_wide;
    x_low_sq  <= x_low * x_low;
    y_low_sq  <= y_low * y_low;
  end

  // Pairs of like terms
  logic [ HIGH_PAIR_W-1:0] high_pair;
  logic [CROSS_PAIR_W-1:0] cross_pair;
  logic [       2*SPLIT:0] low_pair;

  always_ff @(posedge clk) begin
    high_pair  <= x_high_sq + y_high_sq;
    cross_pair <= CROSS_PAIR_W'(x_cross) + CROSS_PAIR_W'(y_cross);
    low_pair   <= (2 * SPLIT + 1)'(x_low_sq) + (2 * SPLIT + 1)'(y_low_sq);
  end

  // Cross and low terms first, then the high term. The bits below each shift pass through.
  logic [       SQ_W-1:0] low_mid;
  logic [HIGH_PAIR_W-1:0] high_pair_q;
  logic [       SQ_W-1:0] magnitude;

  always_ff @(posedge clk) begin
    low_mid     <= {cross_pair + CROSS_PAIR_W'(low_pair[2*SPLIT:SPLIT+1]), low_pair[SPLIT:0]};
    high_pair_q <= high_pair;
  end

  always_ff @(posedge clk) begin
    magnitude <= {high_pair_q + low_mid[SQ_W-1:2*SPLIT], low_mid[2*SPLIT-1:0]};
  end

  // Compare flags against the best so far, which lags one magnitude, and against the
  // previous magnitude
  logic                    cmp_valid;
  logic                    cmp_first;
  logic                    cmp_last;
  logic signed [SUM_W-1:0] cmp_x;
  logic signed [SUM_W-1:0] cmp_y;
  logic        [ SQ_W-1:0] cmp_magnitude;
  logic                    best_hi_gt;
  logic                    best_hi_eq;
  logic                    best_lo_gt;
  logic                    prev_hi_gt;
  logic                    prev_hi_eq;
  logic                    prev_lo_gt;
  logic        [ SQ_W-1:0] best_magnitude;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmp_valid <= 1'b0;
    end else begin
      cmp_valid <= sq_valid[SQ_STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    cmp_first     <= sq_first[SQ_STAGES-1];
    cmp_last      <= sq_last[SQ_STAGES-1];
    cmp_x         <= sq_x[SQ_STAGES-1];
    cmp_y         <= sq_y[SQ_STAGES-1];
    cmp_magnitude <= magnitude;
    best_hi_gt    <= magnitude[SQ_W-1:CMP_SPLIT] > best_magnitude[SQ_W-1:CMP_SPLIT];
    best_hi_eq    <= magnitude[SQ_W-1:CMP_SPLIT] == best_magnitude[SQ_W-1:CMP_SPLIT];
    best_lo_gt    <= magnitude[CMP_SPLIT-1:0] > best_magnitude[CMP_SPLIT-1:0];
    prev_hi_gt    <= magnitude[SQ_W-1:CMP_SPLIT] > cmp_magnitude[SQ_W-1:CMP_SPLIT];
    prev_hi_eq    <= magnitude[SQ_W-1:CMP_SPLIT] == cmp_magnitude[SQ_W-1:CMP_SPLIT];
    prev_lo_gt    <= magnitude[CMP_SPLIT-1:0] > cmp_magnitude[CMP_SPLIT-1:0];
  end

  // Running maximum
  logic take;
  logic took_prev;

  assign take = cmp_first || (took_prev ? (prev_hi_gt || (prev_hi_eq && prev_lo_gt)) :
      (best_hi_gt || (best_hi_eq && best_lo_gt)));

  always_ff @(posedge clk) begin
    if (cmp_valid) begin
      took_prev <= take;
    end
    if (cmp_valid && take) begin
      best_magnitude <= cmp_magnitude;
      best_x <= cmp_x;
      best_y <= cmp_y;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= cmp_valid && cmp_last;
    end
  end

endmodule
