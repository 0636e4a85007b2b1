// Normalization and record assembly of one engine. The 64 sums of a point are brought
// to a block exponent, their sum of squares goes through a table and one Newton step to
// a reciprocal square root, and each sum is scaled to int16 with unit length at 32767.
// The header and eight descriptor beats then leave on consecutive cycles.
module bs_norm
  import bs_pkg::*;
  import bs_desc_pkg::*;
  import bs_norm_tab_pkg::*;
#(
    // Engine number, unused here but kept so that every engine unit takes the same parameters
    /* verilator lint_off UNUSEDPARAM */
    parameter int ENGINE_ID = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,
    bs_vec_if.dst vec,
    bs_rec_if.src rec,
    output logic busy
);
  localparam int MANT_W = 18;
  localparam int SQ_IN_W = 16;
  localparam int SQ_W = 2 * SQ_IN_W;
  localparam int QSUM_W = 37;
  localparam int QSUM_HI_W = QSUM_W - SQ_W;
  localparam int SHIFT_W = 6;
  localparam int K_W = 5;
  localparam int NORM_W = 32;
  localparam int SEED_W = 16;
  localparam int HALF_W = 22;
  localparam int NEWTON_W = 2 * HALF_W;
  localparam int CORR_W = 16;
  localparam int RSQ_W = 25;
  localparam int SCALE_GAIN_W = 19;
  localparam int SCALE_GAIN_PROD_W = RSQ_W + 15;
  localparam int SCALED_W = MANT_W + SCALE_GAIN_W;
  localparam int OUT_MAX = 32767;
  localparam int MUL_LAT = 2;
  localparam int RSQ_STAGES = 12;
  localparam int VALUES = DESC_DIM;
  localparam int COUNT_W = 7;

  typedef enum logic [2:0] {
    NORM_IDLE,
    NORM_EXP,
    NORM_SQUARE,
    NORM_RSQRT,
    NORM_SCALE,
    NORM_EMIT
  } norm_state_e;

  norm_state_e                         state;
  logic        [          COUNT_W-1:0] count;

  // Point
  // The window rows of the point are not part of the record
  /* verilator lint_off UNUSEDSIGNAL */
  bs_point_t                           point;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [           SLOT_W-1:0] slot;
  logic                                upright;
  logic        [          ANGLE_W-1:0] angle;

  // Sums, rotated through position 0, and results
  logic signed [       DESC_SUM_W-1:0] sums        [VALUES];
  logic        [       DESC_SUM_W-1:0] magnitude;
  logic signed [          SHIFT_W-1:0] mant_shift;
  logic signed [       DESC_OUT_W-1:0] results     [VALUES];

  // Square pass
  logic                                sq_issue;
  logic        [                  3:0] sq_valid;
  logic signed [           MANT_W-1:0] sq_mant;
  logic signed [          SQ_IN_W-1:0] sq_half;
  logic        [             SQ_W-1:0] sq_value;
  logic        [             SQ_W-1:0] qsum_lo;
  logic        [        QSUM_HI_W-1:0] qsum_hi;
  logic                                qsum_carry;

  // Reciprocal square root
  logic        [       RSQ_STAGES-1:0] rsq_stage;
  logic        [           QSUM_W-1:0] qsum;
  logic                                qsum_zero;
  logic        [              K_W-1:0] qk;
  // Low bits of the normalized sum, the squared seed and the products fall below the
  // precision kept, and their top bits only repeat a known value
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [           NORM_W-1:0] qnorm;
  logic        [           SEED_W-1:0] seed;
  logic        [           HALF_W-1:0] qnorm_half;
  logic        [         2*SEED_W-1:0] seed_sq;
  logic        [         NEWTON_W-1:0] newton_prod;
  logic signed [           CORR_W-1:0] corr;
  logic signed [  SEED_W+CORR_W+1-1:0] seed_corr;
  logic        [            RSQ_W-1:0] rsq;
  logic        [SCALE_GAIN_PROD_W-1:0] gain_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [     SCALE_GAIN_W-1:0] gain;

  // Scale pass
  logic                                sc_issue;
  logic        [          MUL_LAT+3:0] sc_valid;
  logic signed [           MANT_W-1:0] sc_mant;
  logic        [         SCALED_W-1:0] sc_prod;
  logic signed [       DESC_SUM_W-1:0] sc_trunc;
  logic signed [       DESC_SUM_W-1:0] sc_round;
  logic signed [       DESC_OUT_W-1:0] sc_out;

  // Mantissa of a sum at the block exponent
  function automatic logic signed [MANT_W-1:0] mantissa(input logic signed [DESC_SUM_W-1:0] value,
                                                        input logic signed [SHIFT_W-1:0] shift);
    // Only the low bits of the shifted value are significant
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [DESC_SUM_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    if (shift >= 0) shifted = value >>> shift;
    else shifted = value <<< (-shift);
    return shifted[MANT_W-1:0];
  endfunction

  function automatic logic [4:0] msb32(input logic [31:0] value);
    logic [4:0] index;
    index = '0;
    for (int i = 0; i < 32; i++) if (value[i]) index = 5'(i);
    return index;
  endfunction

  function automatic logic [5:0] msb37(input logic [QSUM_W-1:0] value);
    logic [5:0] index;
    index = '0;
    for (int i = 0; i < QSUM_W; i++) if (value[i]) index = 6'(i);
    return index;
  endfunction

  // Sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= NORM_IDLE;
      count <= '0;
    end else begin
      unique case (state)
        NORM_IDLE: begin
          if (vec.valid && vec.beat == 4'd15) state <= NORM_EXP;
        end
        NORM_EXP: begin
          state <= NORM_SQUARE;
          count <= '0;
        end
        NORM_SQUARE: begin
          if (count != COUNT_W'(VALUES)) count <= count + 1'b1;
          else if (!(|sq_valid)) state <= NORM_RSQRT;
        end
        NORM_RSQRT: begin
          if (rsq_stage[RSQ_STAGES-1]) begin
            state <= NORM_SCALE;
            count <= '0;
          end
        end
        NORM_SCALE: begin
          if (count != COUNT_W'(VALUES)) count <= count + 1'b1;
          else if (!(|sc_valid)) begin
            state <= NORM_EMIT;
            count <= '0;
          end
        end
        NORM_EMIT: begin
          count <= count + 1'b1;
          if (count == COUNT_W'(REC_BEATS - 1)) state <= NORM_IDLE;
        end
        default: state <= NORM_IDLE;
      endcase
    end
  end

  assign sq_issue = (state == NORM_SQUARE) && (count != COUNT_W'(VALUES));
  assign sc_issue = (state == NORM_SCALE) && (count != COUNT_W'(VALUES));

  // Sums in, four per beat; both passes rotate them through position 0
  always_ff @(posedge clk) begin
    if (vec.valid) begin
      for (int n = 0; n < VALUES - 4; n++) sums[n] <= sums[n+4];
      for (int k = 0; k < 4; k++) sums[VALUES-4+k] <= vec.sums[k];
    end else if (sq_issue || sc_issue) begin
      for (int n = 0; n < VALUES - 1; n++) sums[n] <= sums[n+1];
      sums[VALUES-1] <= sums[0];
    end
  end

  always_ff @(posedge clk) begin
    if (vec.valid && vec.beat == 4'd0) begin
      point <= vec.point;
      slot <= vec.slot;
      upright <= vec.upright;
      angle <= vec.angle;
    end
  end

  // Block exponent
  always_ff @(posedge clk) begin
    if (vec.valid) begin
      logic [DESC_SUM_W-1:0] beat_or;
      beat_or = '0;
      for (int k = 0; k < 4; k++) begin
        beat_or = beat_or | (vec.sums[k][DESC_SUM_W-1] ? ~vec.sums[k] : vec.sums[k]);
      end
      magnitude <= (vec.beat == 4'd0) ? beat_or : (magnitude | beat_or);
    end
    if (state == NORM_EXP) mant_shift <= $signed({1'b0, msb32(magnitude)}) - SHIFT_W'(16);
  end

  // Square pass: mantissa, quarter, square, sum. The fourth valid bit only holds the
  // pass open for the carry of the last addition, so the latency never depends on data.
  always_ff @(posedge clk) begin
    if (!rst_n) sq_valid <= '0;
    else sq_valid <= {sq_valid[2:0], sq_issue};
  end

  always_ff @(posedge clk) begin
    logic signed [MANT_W:0] quarter;
    sq_mant <= mantissa(sums[0], mant_shift);
    quarter = ((MANT_W + 1)'(sq_mant) + (MANT_W + 1)'(2)) >>> 2;
    sq_half  <= (quarter > (MANT_W + 1)'(OUT_MAX)) ? SQ_IN_W'(OUT_MAX) : quarter[SQ_IN_W-1:0];
    sq_value <= SQ_W'(sq_half * sq_half);
  end

  always_ff @(posedge clk) begin
    if (state == NORM_EXP) begin
      qsum_lo <= '0;
      qsum_hi <= '0;
      qsum_carry <= 1'b0;
    end else begin
      if (sq_valid[2]) {qsum_carry, qsum_lo} <= {1'b0, qsum_lo} + {1'b0, sq_value};
      else qsum_carry <= 1'b0;
      qsum_hi <= qsum_hi + QSUM_HI_W'(qsum_carry);
    end
  end

  // Reciprocal square root, one stage per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) rsq_stage <= '0;
    else
      rsq_stage <= {
        rsq_stage[RSQ_STAGES-2:0],
        (state == NORM_SQUARE) && (count == COUNT_W'(VALUES)) && !(|sq_valid)
      };
  end

  always_ff @(posedge clk) begin
    logic [5:0] top;
    // Stage 0: total and exponent
    qsum <= {qsum_hi, qsum_lo};
    top = msb37({qsum_hi, qsum_lo});
    qk <= K_W'(top >> 1);
    qsum_zero <= ({qsum_hi, qsum_lo} == '0);
    // Stage 1: Q / 4^k with 30 fraction bits
    if ({qk, 1'b0} <= 6'd30) qnorm <= NORM_W'(qsum << (6'd30 - {qk, 1'b0}));
    else qnorm <= NORM_W'(qsum >> ({qk, 1'b0} - 6'd30));
    // Stage 2: table
    seed <= norm_rsqrt_seed(qnorm[NORM_W-1:NORM_W-9]);
    qnorm_half <= qnorm[NORM_W-1:NORM_W-HALF_W];
    // Stage 3: seed squared
    seed_sq <= seed * seed;
  end

  // Stages 4 and 5: (N >> 10) * (y0^2 >> 10)
  bs_desc_mul #(
      .A_W     (HALF_W),
      .A_SIGNED(1'b0),
      .B_W     (HALF_W),
      .B_SIGNED(1'b0),
      .P_W     (NEWTON_W)
  ) u_newton_mul (
      .clk(clk),
      .a  (qnorm_half),
      .b  (seed_sq[2*SEED_W-1:2*SEED_W-HALF_W]),
      .p  (newton_prod)
  );

  // Stage 6: c = (2^42 - product) >>> 21. The product lies within 2^36 of 2^42, so the
  // low 37 bits of its negation are the signed difference.
  always_ff @(posedge clk) begin
    corr <= CORR_W'(~newton_prod[36:21]) + CORR_W'(newton_prod[20:0] == '0);
  end

  // Stage 7: y0 * c; stage 8: Y
  always_ff @(posedge clk) begin
    seed_corr <= $signed({1'b0, seed}) * corr;
    rsq <= RSQ_W'({seed, 8'd0}) + RSQ_W'(seed_corr >>> 14);
  end

  // Stages 9 and 10: G = 32767 * Y >> 20
  bs_desc_mul #(
      .A_W     (RSQ_W),
      .A_SIGNED(1'b0),
      .B_W     (15),
      .B_SIGNED(1'b0),
      .P_W     (SCALE_GAIN_PROD_W)
  ) u_gain_mul (
      .clk(clk),
      .a  (rsq),
      .b  (15'd32767),
      .p  (gain_prod)
  );

  assign gain = gain_prod[SCALE_GAIN_PROD_W-2:20];

  // Scale pass: mantissa, product, shift, round, clamp
  always_ff @(posedge clk) begin
    if (!rst_n) sc_valid <= '0;
    else sc_valid <= {sc_valid[MUL_LAT+2:0], sc_issue};
  end

  always_ff @(posedge clk) begin
    sc_mant <= mantissa(sums[0], mant_shift);
  end

  bs_desc_mul #(
      .A_W     (MANT_W),
      .A_SIGNED(1'b1),
      .B_W     (SCALE_GAIN_W),
      .B_SIGNED(1'b0),
      .P_W     (SCALED_W)
  ) u_scale_mul (
      .clk(clk),
      .a  (sc_mant),
      .b  (gain),
      .p  (sc_prod)
  );

  always_ff @(posedge clk) begin
    sc_trunc <= DESC_SUM_W'($signed(sc_prod) >>> (qk + K_W'(5)));
    sc_round <= (sc_trunc + DESC_SUM_W'(1)) >>> 1;
    if (qsum_zero) sc_out <= '0;
    else if (sc_round > DESC_SUM_W'(OUT_MAX)) sc_out <= DESC_OUT_W'(OUT_MAX);
    else if (sc_round < -DESC_SUM_W'(OUT_MAX)) sc_out <= -DESC_OUT_W'(OUT_MAX);
    else sc_out <= sc_round[DESC_OUT_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (sc_valid[MUL_LAT+3]) begin
      for (int n = 0; n < VALUES - 1; n++) results[n] <= results[n+1];
      results[VALUES-1] <= sc_out;
    end else if (state == NORM_EMIT && count != '0) begin
      for (int n = 0; n < VALUES - 8; n++) results[n] <= results[n+8];
    end
  end

  // Record beats
  always_ff @(posedge clk) begin
    if (!rst_n) rec.valid <= 1'b0;
    else rec.valid <= (state == NORM_EMIT);
  end

  always_ff @(posedge clk) begin
    bs_rec_hdr_t header;
    header.x = point.x;
    header.y = point.y;
    header.scale_code = 8'(point.scale);
    header.flags = '0;
    header.flags[FLAG_LAP] = point.lap_sign;
    header.flags[FLAG_UPRIGHT] = upright;
    header.angle = angle;
    header.response = point.response;
    header.frame_num = point.frame_num;
    header.sigma = point.sigma;
    rec.beat <= BEAT_W'(count);
    if (count == '0) rec.data <= AXI_DATA_W'(header);
    else for (int p = 0; p < 8; p++) rec.data[16*p+:16] <= results[p];
    rec.stream <= point.stream;
    rec.frame  <= point.frame;
    rec.epoch  <= point.epoch;
    rec.slot   <= slot;
  end

  assign busy = (state != NORM_IDLE) || vec.valid || rec.valid;
endmodule
