// Second half of the sub-pixel solve, stages 10 to 24. The determinant and the three
// numerators of Cramer's rule are summed from the products of stage 9, and the offsets
// are quotients of two normalized 16-bit values. The quotient takes a reciprocal from a
// table, one Newton step, and a final correction to the exact floor.
module bs_nms_solve_quot
  import bs_pkg::*;
  import bs_nms_pkg::*;
#(
    localparam int P_W = 32
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                in_valid,
    input  bs_nms_meta_t                        in_meta,
    input  logic         [  POS_W-1:0]          in_x,
    input  logic         [  POS_W-1:0]          in_y,
    input  logic         [        2:0][P_W-1:0] in_det_prod,
    input  logic         [2:0][2:0][P_W-1:0]    in_num_prod,
    output logic                                out_valid,
    output bs_nms_meta_t                        out_meta,
    output logic                                out_accept,
    output logic         [COORD_W-1:0]          out_x,
    output logic         [COORD_W-1:0]          out_y,
    output logic         [SIGMA_W-1:0]          out_sigma
);

  localparam int V_W = 16;

  // Stages are numbered as in the whole solve, so that index i holds stage i + 1
  localparam int FIRST = 9;
  localparam int STAGES = 24;
  localparam int S_W = 34;
  localparam int K_W = 6;
  localparam int Q_W = 9;
  localparam int TABLE_BITS = 7;

  // Reciprocal seeds: floor(2**31 / d) at the top of each interval of d, so never above.
  // The table is built at elaboration, because a call with a signal index would be
  // synthesized as a divider.
  typedef logic [15:0] seed_table_t[1<<TABLE_BITS];

  function automatic seed_table_t seed_table();
    seed_table_t table_value;
    for (int index = 0; index < (1 << TABLE_BITS); index++) begin
      longint top;
      top = 64'd32768 + 64'(index + 1) * 64'd256;
      table_value[index] = 16'((64'd1 << 31) / top);
    end
    return table_value;
  endfunction

  localparam seed_table_t SEEDS = seed_table();

  // Entry fields through this half. The position is last read by stage 24, so it stops
  // one stage short of the fields that leave with the result.
  typedef struct packed {
    logic [POS_W-1:0] x;
    logic [POS_W-1:0] y;
  } place_t;

  bs_nms_meta_t [STAGES-1:FIRST] meta;
  place_t       [STAGES-2:FIRST] place;
  logic         [STAGES-1:FIRST] valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:FIRST], in_valid};
    end
    meta[FIRST] <= in_meta;
    for (int i = FIRST + 1; i < STAGES; i++) begin
      meta[i] <= meta[i-1];
    end
    place[FIRST] <= '{x: in_x, y: in_y};
    for (int i = FIRST + 1; i < STAGES - 1; i++) begin
      place[i] <= place[i-1];
    end
  end

  // Products of stage 9, from the cofactor half
  logic signed [P_W-1:0] dp[3];
  logic signed [P_W-1:0] np[3] [3];

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      dp[i] = $signed(in_det_prod[i]);
      for (int j = 0; j < 3; j++) begin
        np[i][j] = $signed(in_num_prod[i][j]);
      end
    end
  end

  // Stages 10 and 11: sums
  logic signed [S_W-1:0] det_part;
  logic signed [P_W-1:0] det_last;
  logic signed [S_W-1:0] num_part [3];
  logic signed [P_W-1:0] num_last [3];
  logic signed [S_W-1:0] det11;
  logic signed [S_W-1:0] num11    [3];

  always_ff @(posedge clk) begin
    det_part <= S_W'(dp[0]) + S_W'(dp[1]);
    det_last <= dp[2];
    for (int i = 0; i < 3; i++) begin
      num_part[i] <= S_W'(np[i][0]) + S_W'(np[i][1]);
      num_last[i] <= np[i][2];
    end
    det11 <= det_part + S_W'(det_last);
    for (int i = 0; i < 3; i++) begin
      num11[i] <= num_part[i] + S_W'(num_last[i]);
    end
  end

  // Stage 12: magnitudes and signs
  logic [S_W-1:0]          det_mag;
  logic [    2:0][S_W-1:0] num_mag;
  logic                    det_neg;
  logic [    2:0]          num_pos;

  always_ff @(posedge clk) begin
    det_mag <= det11[S_W-1] ? S_W'(-det11) : S_W'(det11);
    det_neg <= det11[S_W-1];
    for (int i = 0; i < 3; i++) begin
      num_mag[i] <= num11[i][S_W-1] ? S_W'(-num11[i]) : S_W'(num11[i]);
      num_pos[i] <= !num11[i][S_W-1] && (num11[i] != '0);
    end
  end

  // Stage 13: acceptance and quotient scale
  logic                    accept13;
  logic                    down13;
  logic [K_W-1:0]          rshift13;
  logic [K_W-1:0]          lshift13;
  logic [S_W-1:0]          det13;
  logic [    2:0][S_W-1:0] num13;
  logic [    2:0]          pos13;

  // Register the shift amounts rather than the bit length. A register loaded only from a
  // chain of constants is taken by Yosys for a state machine, and extracting it twice in
  // the hierarchical flow leaves cells that crash opt_clean.
  always_ff @(posedge clk) begin
    logic           ok;
    logic [K_W-1:0] len;
    ok = det_neg;
    for (int i = 0; i < 3; i++) begin
      ok = ok && ({num_mag[i], 1'b0} <= {1'b0, det_mag});
    end
    len = '0;
    for (int i = 0; i < S_W; i++) begin
      if (det_mag[i]) begin
        len = K_W'(i + 1);
      end
    end
    accept13 <= ok;
    down13 <= len >= K_W'(V_W);
    rshift13 <= len - K_W'(V_W);
    lshift13 <= K_W'(V_W) - len;
    det13 <= det_mag;
    num13 <= num_mag;
    pos13 <= num_pos;
  end

  // Stage 14: normalize to 16 bits
  logic [V_W-1:0]          dn;
  logic [    2:0][V_W-1:0] nn;

  always_ff @(posedge clk) begin
    if (down13) begin
      dn <= V_W'(det13 >> rshift13);
      for (int i = 0; i < 3; i++) begin
        nn[i] <= V_W'(num13[i] >> rshift13);
      end
    end else begin
      dn <= V_W'(det13 << lshift13);
      for (int i = 0; i < 3; i++) begin
        nn[i] <= V_W'(num13[i] << lshift13);
      end
    end
  end

  // Stages 15 to 19: reciprocal by table and one Newton step
  logic [  V_W-1:0]               rcp0;
  logic [  V_W-1:0]               dn15;
  logic [2*V_W-1:0]               dr16;
  logic [  V_W-1:0]               rcp16;
  logic [  V_W-1:0]               dn16;
  logic [    V_W:0]               err17;
  logic [  V_W-1:0]               rcp17;
  logic [  V_W-1:0]               dn17;
  logic [  2*V_W:0]               corr18;
  logic [  V_W-1:0]               rcp18;
  logic [  V_W-1:0]               dn18;
  logic [    V_W:0]               rcp19;
  logic [  V_W-1:0]               dn19;
  logic [      4:0][2:0][V_W-1:0] nn_pipe;

  always_ff @(posedge clk) begin
    rcp0 <= SEEDS[dn[V_W-2-:TABLE_BITS]];
    dn15 <= dn;
    dr16 <= dn15 * rcp0;
    rcp16 <= rcp0;
    dn16 <= dn15;
    err17 <= (V_W + 1)'(((2 * V_W)'(1) << 31) - dr16 >> 8);
    rcp17 <= rcp16;
    dn17 <= dn16;
    corr18 <= rcp17 * err17;
    rcp18 <= rcp17;
    dn18 <= dn17;
    rcp19 <= (V_W + 1)'(rcp18) + (V_W + 1)'(corr18 >> 23);
    dn19 <= dn18;
    nn_pipe[0] <= nn;
    for (int i = 1; i < 5; i++) begin
      nn_pipe[i] <= nn_pipe[i-1];
    end
  end

  // Stages 20 to 22: quotient, corrected to the exact floor
  logic [    2:0][    Q_W-1:0] q20;
  logic [    2:0][    V_W-1:0] nn20;
  logic [V_W-1:0]              dn20;
  logic [    2:0][V_W+Q_W-1:0] qd21;
  logic [    2:0][    Q_W-1:0] q21;
  logic [    2:0][    V_W-1:0] nn21;
  logic [V_W-1:0]              dn21;
  logic [    2:0][    Q_W-1:0] q22;

  logic [    2:0][V_W+Q_W-1:0] remainder;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      remainder[i] = ((V_W + Q_W)'(nn21[i]) << 8) - qd21[i];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 3; i++) begin
      logic [2*V_W:0] prod;
      prod = (2 * V_W + 1)'(nn_pipe[4][i]) * (2 * V_W + 1)'(rcp19);
      q20[i]  <= Q_W'(prod >> 23);
      qd21[i] <= q20[i] * dn20;
      q22[i]  <= q21[i] + Q_W'(remainder[i] >= (V_W + Q_W)'(dn21));
    end
    nn20 <= nn_pipe[4];
    dn20 <= dn19;
    q21  <= q20;
    nn21 <= nn20;
    dn21 <= dn20;
  end

  // Stage 23: signed offsets, stage 24: candidate fields
  logic signed [     Q_W:0]      delta       [3];
  logic        [STAGES-1:0][2:0] pos_pipe;
  logic        [STAGES-1:0]      accept_pipe;

  always_ff @(posedge clk) begin
    pos_pipe[13] <= pos13;
    accept_pipe[13] <= accept13;
    for (int i = 14; i < STAGES; i++) begin
      pos_pipe[i] <= pos_pipe[i-1];
      accept_pipe[i] <= accept_pipe[i-1];
    end
    for (int i = 0; i < 3; i++) begin
      delta[i] <= pos_pipe[21][i] ? -(Q_W + 1)'(q22[i]) : (Q_W + 1)'(q22[i]);
    end
  end

  always_ff @(posedge clk) begin
    logic        [SCALE_W-1:0] scale;
    place_t                    m;
    logic                      octave2;
    logic signed [    Q_W+1:0] step_x;
    logic signed [    Q_W+1:0] step_y;
    logic signed [   Q_W+10:0] step_s;
    logic        [SIGMA_W-1:0] base;
    logic signed [    Q_W+1:0] off_x;
    logic signed [    Q_W+1:0] off_y;
    logic signed [SIGMA_W-1:0] off_s;
    scale = meta[STAGES-2].scale;
    m = place[STAGES-2];
    octave2 = scale[1];
    step_x = octave2 ? ((Q_W + 2)'(delta[0]) <<< 1) : (Q_W + 2)'(delta[0]);
    step_y = octave2 ? ((Q_W + 2)'(delta[1]) <<< 1) : (Q_W + 2)'(delta[1]);
    step_s = (Q_W + 11)'(delta[2]) * (octave2 ? (Q_W + 11)'(410) : (Q_W + 11)'(205));
    case (scale)
      2'd0: base = SIGMA_W'(512);
      2'd1: base = SIGMA_W'(717);
      2'd2: base = SIGMA_W'(922);
      default: base = SIGMA_W'(1331);
    endcase
    off_x = (step_x + (Q_W + 2)'(8)) >>> 4;
    off_y = (step_y + (Q_W + 2)'(8)) >>> 4;
    off_s = SIGMA_W'((step_s + (Q_W + 11)'(128)) >>> 8);
    out_x <= {m.x, 4'd0} + COORD_W'(off_x);
    out_y <= {m.y, 4'd0} + COORD_W'(off_y);
    out_sigma <= base + SIGMA_W'(off_s);
    out_accept <= accept_pipe[STAGES-2];
  end

  assign out_valid = valid[STAGES-1];
  assign out_meta  = meta[STAGES-1];

endmodule
