// First half of the sub-pixel solve, stages 1 to 9. The matrix and right side are brought
// to 16 bits by a common shift, the six cofactors of the symmetric matrix are formed, and
// they are brought to 16 bits by a second common shift. Stage 9 multiplies them into the
// products of the determinant and the three numerators of Cramer's rule. The derivative
// terms are used only by stage 1, so just the entry's position and the fields that bs_nms
// reads travel on with the products.
module bs_nms_solve_cof
  import bs_pkg::*;
  import bs_nms_pkg::*;
#(
    localparam int V_W = 16,
    localparam int P_W = 32
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // The queue's valid flag arrives as ent_valid, so ent.valid is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  bs_nms_ent_t                       ent,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              ent_valid,
    output logic                              out_valid,
    output bs_nms_meta_t                      out_meta,
    output logic         [POS_W-1:0]          out_x,
    output logic         [POS_W-1:0]          out_y,
    output logic         [      2:0][P_W-1:0] out_det_prod,
    output logic         [2:0][2:0][P_W-1:0]  out_num_prod
);

  localparam int STAGES = 9;
  localparam int M_W = A_W + 2;
  localparam int E_W = $clog2(M_W + 1);

  function automatic logic [E_W-1:0] bit_length(input logic [M_W-1:0] value);
    logic [E_W-1:0] len;
    len = '0;
    for (int i = 0; i < M_W; i++) begin
      if (value[i]) begin
        len = E_W'(i + 1);
      end
    end
    return len;
  endfunction

  // Two's complement negation by a prefix OR of the lower bits. Synthesis keeps a plain
  // minus as a ripple carry, and the path from the entry port through it to mag1 was
  // 2.6 ps short after global routing behind the 706 ps input budget of this half.
  function automatic logic [M_W-1:0] negate(input logic [M_W-1:0] value);
    logic [M_W-1:0] below;
    below = value << 1;
    for (int step = 1; step < M_W; step *= 2) begin
      below = below | (below << step);
    end
    return value ^ below;
  endfunction

  function automatic logic [M_W-1:0] magnitude(input logic signed [M_W-1:0] value);
    return value[M_W-1] ? negate(value) : M_W'(value);
  endfunction

  // Entry fields through this half
  typedef struct packed {
    bs_nms_meta_t     meta;
    logic [POS_W-1:0] x;
    logic [POS_W-1:0] y;
  } carry_t;

  carry_t [STAGES-1:0] carry;
  logic   [STAGES-1:0] valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:0], ent_valid};
    end
    carry[0] <= '{
        meta: '{
            is_tok: ent.is_tok,
            stream: ent.stream,
            scale: ent.scale,
            c: ent.c,
            lap: ent.lap,
            tok: ent.tok
        },
        x: ent.x,
        y: ent.y
    };
    for (int i = 1; i < STAGES; i++) begin
      carry[i] <= carry[i-1];
    end
  end

  // Stage 1: matrix, right side and their largest magnitude
  logic signed [M_W-1:0] mat1 [6];
  logic signed [M_W-1:0] rhs1 [3];
  logic        [M_W-1:0] mag1;

  always_ff @(posedge clk) begin
    logic signed [M_W-1:0] m   [6];
    logic signed [M_W-1:0] r   [3];
    logic        [M_W-1:0] acc;
    m[0] = M_W'($signed(ent.a[0])) <<< 2;
    m[1] = M_W'($signed(ent.a[1])) <<< 2;
    m[2] = M_W'($signed(ent.a[2])) <<< 2;
    m[3] = M_W'($signed(ent.b[0]));
    m[4] = M_W'($signed(ent.b[1]));
    m[5] = M_W'($signed(ent.b[2]));
    for (int i = 0; i < 3; i++) begin
      r[i] = negate(M_W'($signed(ent.g[i])) <<< 1);
    end
    acc = '0;
    for (int i = 0; i < 6; i++) begin
      acc = acc | magnitude(m[i]);
    end
    for (int i = 0; i < 3; i++) begin
      acc = acc | magnitude(r[i]);
    end
    mat1 <= m;
    rhs1 <= r;
    mag1 <= acc;
  end

  // Stage 2: first shift
  logic signed [M_W-1:0] mat2[6];
  logic signed [M_W-1:0] rhs2[3];
  logic        [E_W-1:0] e1;

  always_ff @(posedge clk) begin
    logic [E_W-1:0] len;
    len = bit_length(mag1);
    e1   <= (len > E_W'(15)) ? len - E_W'(15) : '0;
    mat2 <= mat1;
    rhs2 <= rhs1;
  end

  // Stage 3: 16-bit matrix (order 00, 11, 22, 01, 02, 12)
  logic signed [V_W-1:0] mv[6];
  logic signed [V_W-1:0] rv[3];

  always_ff @(posedge clk) begin
    for (int i = 0; i < 6; i++) begin
      mv[i] <= V_W'(mat2[i] >>> e1);
    end
    for (int i = 0; i < 3; i++) begin
      rv[i] <= V_W'(rhs2[i] >>> e1);
    end
  end

  // Stage 4: cofactor products
  logic signed [P_W-1:0] cp [12];
  logic signed [V_W-1:0] mv4[ 6];
  logic signed [V_W-1:0] rv4[ 3];

  always_ff @(posedge clk) begin
    cp[0] <= mv[1] * mv[2];
    cp[1] <= mv[5] * mv[5];
    cp[2] <= mv[0] * mv[2];
    cp[3] <= mv[4] * mv[4];
    cp[4] <= mv[0] * mv[1];
    cp[5] <= mv[3] * mv[3];
    cp[6] <= mv[4] * mv[5];
    cp[7] <= mv[3] * mv[2];
    cp[8] <= mv[3] * mv[5];
    cp[9] <= mv[4] * mv[1];
    cp[10] <= mv[3] * mv[4];
    cp[11] <= mv[0] * mv[5];
    mv4 <= mv;
    rv4 <= rv;
  end

  // Stage 5: cofactors (order 00, 11, 22, 01, 02, 12)
  logic signed [P_W-1:0] cof[6];
  logic signed [V_W-1:0] mv5[6];
  logic signed [V_W-1:0] rv5[3];

  always_ff @(posedge clk) begin
    for (int i = 0; i < 6; i++) begin
      cof[i] <= cp[2*i] - cp[2*i+1];
    end
    mv5 <= mv4;
    rv5 <= rv4;
  end

  // Stage 6: largest cofactor magnitude
  logic        [M_W-1:0] mag6;
  logic signed [P_W-1:0] cof6 [6];
  logic signed [V_W-1:0] mv6  [6];
  logic signed [V_W-1:0] rv6  [3];

  always_ff @(posedge clk) begin
    logic [M_W-1:0] acc;
    acc = '0;
    for (int i = 0; i < 6; i++) begin
      acc = acc | magnitude(M_W'(cof[i]));
    end
    mag6 <= acc;
    cof6 <= cof;
    mv6  <= mv5;
    rv6  <= rv5;
  end

  // Stage 7: second shift amount
  logic        [E_W-1:0] e2;
  logic signed [P_W-1:0] cof7[6];
  logic signed [V_W-1:0] mv7 [6];
  logic signed [V_W-1:0] rv7 [3];

  always_ff @(posedge clk) begin
    logic [E_W-1:0] len;
    len = bit_length(mag6);
    e2   <= (len > E_W'(15)) ? len - E_W'(15) : '0;
    cof7 <= cof6;
    mv7  <= mv6;
    rv7  <= rv6;
  end

  // Stage 8: 16-bit cofactors
  logic signed [V_W-1:0] cv [6];
  logic signed [V_W-1:0] mv8[6];
  logic signed [V_W-1:0] rv8[3];

  always_ff @(posedge clk) begin
    for (int i = 0; i < 6; i++) begin
      cv[i] <= V_W'(cof7[i] >>> e2);
    end
    mv8 <= mv7;
    rv8 <= rv7;
  end

  // Stage 9: determinant and numerator products. The half ends on these registers, so
  // that the products are not timed behind the input budget of the quotient half's run.
  logic signed [P_W-1:0] dp[3];
  logic signed [P_W-1:0] np[3] [3];

  always_ff @(posedge clk) begin
    logic signed [V_W-1:0] c[3][3];
    c[0][0] = cv[0];
    c[1][1] = cv[1];
    c[2][2] = cv[2];
    c[0][1] = cv[3];
    c[1][0] = cv[3];
    c[0][2] = cv[4];
    c[2][0] = cv[4];
    c[1][2] = cv[5];
    c[2][1] = cv[5];
    dp[0] <= mv8[0] * c[0][0];
    dp[1] <= mv8[3] * c[0][1];
    dp[2] <= mv8[4] * c[0][2];
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) begin
        np[i][j] <= c[i][j] * rv8[j];
      end
    end
  end

  // Outputs
  always_comb begin
    for (int i = 0; i < 3; i++) begin
      out_det_prod[i] = dp[i];
      for (int j = 0; j < 3; j++) begin
        out_num_prod[i][j] = np[i][j];
      end
    end
  end

  assign out_valid = valid[STAGES-1];
  assign out_meta = carry[STAGES-1].meta;
  assign out_x = carry[STAGES-1].x;
  assign out_y = carry[STAGES-1].y;

endmodule
