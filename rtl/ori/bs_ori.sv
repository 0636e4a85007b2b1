// Orientation of one point at a time. We read the 15x15 interpolated integral lattice
// around the point, one request per clock, and stream the answers through the Haar,
// weighting and binning pipelines. After the last answer the sector search picks the
// strongest pi/3 sector, and a CORDIC turns its sum into the angle with its cosine and
// sine, which wait on ori_o until the descriptor unit takes them.
module bs_ori
  import bs_pkg::*;
  import bs_ori_pkg::*;
#(
    // Names the engine in the instance list only
    /* verilator lint_off UNUSEDPARAM */
    parameter int ENGINE_ID = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        start_valid,
    input  bs_point_t                   start_point,
    input  logic                        start_upright,
    input  logic         [  SLOT_W-1:0] start_slot,
    output logic                        start_ready,
           bs_smp_if.eng                lane,
           bs_ori_if.src                ori_o,
    output logic                        sii_done,
    output logic         [STREAM_W-1:0] sii_stream,
    output logic         [ SCALE_W-1:0] sii_scale,
    output logic                        busy
);

  localparam int SETUP_STAGES = 3;
  localparam int PRODUCT_W = GRID_DIV_W + 15;
  localparam int RECIP_SPLIT = 13;
  localparam int WEIGHT_DELAY = CORDIC_ITER;
  localparam logic signed [TRIG_W-1:0] TRIG_ONE = TRIG_W'(1 << (TRIG_W - 2));

  // The dispatch deadline takes ENG_ORI_CYCLES_MAX as the orientation's latency, so a
  // build whose latency is longer must not elaborate.
  if (ORI_LAT > ENG_ORI_CYCLES_MAX) begin : g_latency_over_bound
    $error("ORI_LAT = %0d is over ENG_ORI_CYCLES_MAX = %0d", ORI_LAT, ENG_ORI_CYCLES_MAX);
  end

  // Point held from acceptance to the output handshake
  logic                   occupied;
  logic                   start_fire;
  logic                   out_fire;
  bs_point_t              point_q;
  logic                   upright_q;
  logic      [SLOT_W-1:0] slot_q;

  assign start_ready = rst_n && !occupied;
  assign start_fire = start_valid && start_ready;
  assign busy = occupied;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= 1'b0;
    end else if (start_fire) begin
      occupied <= 1'b1;
    end else if (out_fire) begin
      occupied <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start_fire) begin
      point_q <= start_point;
      upright_q <= start_upright;
      slot_q <= start_slot;
    end
  end

  // Sample position: (coord + 0.5) * 2**26 / s0 by the reciprocal, split in two products
  logic                   setup_valid[SETUP_STAGES];
  logic [ GRID_DIV_W-1:0] dividend_x;
  logic [ GRID_DIV_W-1:0] dividend_y;
  logic [           26:0] recip;
  logic [  PRODUCT_W-1:0] x_high;
  logic [  PRODUCT_W-1:0] x_low;
  logic [  PRODUCT_W-1:0] y_high;
  logic [  PRODUCT_W-1:0] y_low;
  logic [SMP_COORD_W-1:0] quotient_x;
  logic [SMP_COORD_W-1:0] quotient_y;

  assign dividend_x = {17'(point_q.x) + 17'd8, (SMP_FRAC_W - COORD_FRAC_W)'(0)};
  assign dividend_y = {17'(point_q.y) + 17'd8, (SMP_FRAC_W - COORD_FRAC_W)'(0)};
  assign recip = SCALE_RECIP[point_q.scale];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SETUP_STAGES; s++) begin
        setup_valid[s] <= 1'b0;
      end
    end else begin
      setup_valid[0] <= start_fire && !start_upright;
      for (int s = 1; s < SETUP_STAGES; s++) begin
        setup_valid[s] <= setup_valid[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    x_high <= PRODUCT_W'(dividend_x) * PRODUCT_W'(recip[26:RECIP_SPLIT]);
    x_low  <= PRODUCT_W'(dividend_x) * PRODUCT_W'(recip[RECIP_SPLIT-1:0]);
    y_high <= PRODUCT_W'(dividend_y) * PRODUCT_W'(recip[26:RECIP_SPLIT]);
    y_low  <= PRODUCT_W'(dividend_y) * PRODUCT_W'(recip[RECIP_SPLIT-1:0]);
  end

  always_ff @(posedge clk) begin
    quotient_x <= SMP_COORD_W'((x_high + (x_low >> RECIP_SPLIT)) >> RECIP_SPLIT);
    quotient_y <= SMP_COORD_W'((y_high + (y_low >> RECIP_SPLIT)) >> RECIP_SPLIT);
  end

  // Lattice requests, row by row from offset (-7, -7); u = quotient - 1.0, so the first
  // column sits at quotient - 8.0
  localparam logic [SMP_COORD_W-1:0] FIRST_OFFSET = SMP_COORD_W'(((LATTICE + 1) / 2) << SMP_FRAC_W);
  localparam logic [SMP_COORD_W-1:0] CELL = SMP_COORD_W'(1 << SMP_FRAC_W);

  logic                     issuing;
  logic [   READ_CNT_W-1:0] issued;
  logic [LATTICE_IDX_W-1:0] issue_col;
  logic [  SMP_COORD_W-1:0] first_u;
  logic [  SMP_COORD_W-1:0] issue_u;
  logic [  SMP_COORD_W-1:0] issue_v;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing <= 1'b0;
    end else if (setup_valid[SETUP_STAGES-1]) begin
      issuing <= 1'b1;
    end else if (issued == READ_CNT_W'(LATTICE_READS - 1)) begin
      issuing <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (setup_valid[SETUP_STAGES-1]) begin
      issued <= '0;
      issue_col <= '0;
      first_u <= quotient_x - FIRST_OFFSET;
      issue_u <= quotient_x - FIRST_OFFSET;
      issue_v <= quotient_y - FIRST_OFFSET;
    end else if (issuing) begin
      issued <= issued + 1'b1;
      if (issue_col == LATTICE_IDX_W'(LATTICE - 1)) begin
        issue_col <= '0;
        issue_u   <= first_u;
        issue_v   <= issue_v + CELL;
      end else begin
        issue_col <= issue_col + 1'b1;
        issue_u   <= issue_u + CELL;
      end
    end
  end

  assign lane.req_valid = issuing;
  assign lane.req_stream = point_q.stream;
  assign lane.req_scale = point_q.scale;
  assign lane.req_frame = point_q.frame;
  assign lane.req_u = $signed(issue_u);
  assign lane.req_v = $signed(issue_v);
  assign lane.req_last = issuing && (issued == READ_CNT_W'(LATTICE_READS - 1));

  // Answers: lost rows and the end of the SII reads
  logic lost_q;

  always_ff @(posedge clk) begin
    if (!rst_n || start_fire) begin
      lost_q <= 1'b0;
    end else if (lane.rsp_valid && !lane.rsp_ok) begin
      lost_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sii_done <= 1'b0;
    end else begin
      sii_done <= lane.rsp_valid && lane.rsp_last;
    end
  end

  assign sii_stream = point_q.stream;
  assign sii_scale  = point_q.scale;

  // Haar responses
  logic                      haar_valid;
  logic                      haar_sample;
  logic                      haar_last;
  logic signed [  LAT_W-1:0] haar_full_x;
  logic signed [  LAT_W-1:0] haar_full_y;
  logic signed [HRESP_W-1:0] haar_x;
  logic signed [HRESP_W-1:0] haar_y;
  logic        [GAUSS_W-1:0] haar_gauss;

  bs_ori_haar u_haar (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start_fire),
      .in_valid  (lane.rsp_valid),
      .in_last   (lane.rsp_last),
      .in_value  (lane.rsp_data[LAT_W-1:0]),
      .out_valid (haar_valid),
      .out_sample(haar_sample),
      .out_last  (haar_last),
      .out_hx    (haar_full_x),
      .out_hy    (haar_full_y),
      .out_gauss (haar_gauss)
  );

  assign haar_x = HRESP_W'(haar_full_x >>> HAAR_DROP);
  assign haar_y = HRESP_W'(haar_full_y >>> HAAR_DROP);

  // Weighting, delayed to meet the bin
  logic signed [WRESP_W-1:0] weighted_x;
  logic signed [WRESP_W-1:0] weighted_y;
  logic signed [WRESP_W-1:0] delay_x[WEIGHT_DELAY];
  logic signed [WRESP_W-1:0] delay_y[WEIGHT_DELAY];

  bs_ori_weight u_weight (
      .clk  (clk),
      .hx   (haar_x),
      .hy   (haar_y),
      .gauss(haar_gauss),
      .dx   (weighted_x),
      .dy   (weighted_y)
  );

  always_ff @(posedge clk) begin
    delay_x[0] <= weighted_x;
    delay_y[0] <= weighted_y;
    for (int i = 1; i < WEIGHT_DELAY; i++) begin
      delay_x[i] <= delay_x[i-1];
      delay_y[i] <= delay_y[i-1];
    end
  end

  // Bin of each response
  logic                              bin_cordic_valid;
  logic        [       ZANGLE_W-1:0] bin_angle;
  logic        [                1:0] bin_payload;
  logic                              bin_valid;
  logic                              bin_sample;
  logic                              bin_last;
  logic        [          BIN_W-1:0] bin_index;
  logic        [       ZANGLE_W+5:0] bin_scaled;
  logic signed [BIN_CORDIC_IN_W-1:0] bin_in_x;
  logic signed [BIN_CORDIC_IN_W-1:0] bin_in_y;
  logic signed [    COMPANION_W-1:0] bin_cos_unused;
  logic signed [    COMPANION_W-1:0] bin_sin_unused;

  // The bin needs the direction only, so the low bits are dropped
  assign bin_in_x = BIN_CORDIC_IN_W'(haar_x >>> (HRESP_W - BIN_CORDIC_IN_W));
  assign bin_in_y = BIN_CORDIC_IN_W'(haar_y >>> (HRESP_W - BIN_CORDIC_IN_W));

  bs_ori_cordic #(
      .IN_W     (BIN_CORDIC_IN_W),
      .CW       (BIN_CORDIC_W),
      .COMPANION(1'b0),
      .PAYLOAD_W(2)
  ) u_bin_cordic (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (haar_valid),
      .in_x       (bin_in_x),
      .in_y       (bin_in_y),
      .in_payload ({haar_sample, haar_last}),
      .out_valid  (bin_cordic_valid),
      .out_angle  (bin_angle),
      .out_cos    (bin_cos_unused),
      .out_sin    (bin_sin_unused),
      .out_payload(bin_payload)
  );

  // 36 z / 2**20 as 32 z + 4 z
  assign bin_scaled = ({6'd0, bin_angle} << 5) + ({6'd0, bin_angle} << 2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bin_valid <= 1'b0;
    end else begin
      bin_valid <= bin_cordic_valid;
    end
  end

  always_ff @(posedge clk) begin
    bin_sample <= bin_payload[1];
    bin_last   <= bin_payload[0];
    bin_index  <= BIN_W'(bin_scaled >> ZANGLE_W);
  end

  // Sectors
  logic                    sector_done;
  logic signed [SUM_W-1:0] best_x;
  logic signed [SUM_W-1:0] best_y;

  bs_ori_sector u_sector (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (start_fire),
      .in_valid (bin_valid),
      .in_sample(bin_sample),
      .in_last  (bin_last),
      .in_bin   (bin_index),
      .in_dx    (delay_x[WEIGHT_DELAY-1]),
      .in_dy    (delay_y[WEIGHT_DELAY-1]),
      .done     (sector_done),
      .best_x   (best_x),
      .best_y   (best_y)
  );

  // Angle, cosine and sine of the winner
  logic                          final_valid;
  logic        [   ZANGLE_W-1:0] final_angle;
  logic signed [COMPANION_W-1:0] final_cos;
  logic signed [COMPANION_W-1:0] final_sin;
  logic                          final_zero;

  bs_ori_cordic #(
      .IN_W     (SUM_W),
      .CW       (FINAL_CORDIC_W),
      .COMPANION(1'b1),
      .PAYLOAD_W(1)
  ) u_final_cordic (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (sector_done),
      .in_x       (best_x),
      .in_y       (best_y),
      .in_payload ((best_x == '0) && (best_y == '0)),
      .out_valid  (final_valid),
      .out_angle  (final_angle),
      .out_cos    (final_cos),
      .out_sin    (final_sin),
      .out_payload(final_zero)
  );

  // Output, rounded half up
  localparam int ROUND = 1 << (TRIG_SHIFT - 1);

  logic                          out_valid;
  logic        [    ANGLE_W-1:0] out_angle;
  logic signed [     TRIG_W-1:0] out_cos;
  logic signed [     TRIG_W-1:0] out_sin;
  logic        [   ZANGLE_W-1:0] angle_rounded;
  logic signed [COMPANION_W-1:0] cos_rounded;
  logic signed [COMPANION_W-1:0] sin_rounded;

  assign angle_rounded = final_angle + ZANGLE_W'(ROUND);
  assign cos_rounded = final_cos + COMPANION_W'(ROUND);
  assign sin_rounded = final_sin + COMPANION_W'(ROUND);
  assign out_fire = out_valid && ori_o.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if ((start_fire && start_upright) || final_valid) begin
      out_valid <= 1'b1;
    end else if (out_fire) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if ((start_fire && start_upright) || (final_valid && final_zero)) begin
      out_angle <= '0;
      out_cos   <= TRIG_ONE;
      out_sin   <= '0;
    end else if (final_valid) begin
      out_angle <= ANGLE_W'(angle_rounded >> TRIG_SHIFT);
      out_cos   <= TRIG_W'(cos_rounded >>> TRIG_SHIFT);
      out_sin   <= TRIG_W'(sin_rounded >>> TRIG_SHIFT);
    end
  end

  assign ori_o.valid = out_valid;
  assign ori_o.point = point_q;
  assign ori_o.slot = slot_q;
  assign ori_o.upright = upright_q;
  assign ori_o.lost = lost_q;
  assign ori_o.angle = out_angle;
  assign ori_o.cos_a = out_cos;
  assign ori_o.sin_a = out_sin;

endmodule
