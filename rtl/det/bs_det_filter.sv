// One box-filter Hessian at every column of a row, LANES columns a beat. Each row pair of
// the filter is reduced to a strip of integrals that shifts along the row, so a box sum
// is one difference of two taps. The result is delayed so that every filter of the
// detector delivers the same column at the same time.
module bs_det_filter
  import bs_pkg::*;
  import bs_det_pkg::*;
#(
    parameter int L = 9,
    parameter int LANES = 2,
    parameter bit EVEN_ONLY = 1'b0
) (
    input  logic                                      clk,
    input  logic                                      first,
    input  logic [WIN_ROWS-1:0][ LANES-1:0][LB_W-1:0] rows,
    output logic [   LANES-1:0][RESP_W-1:0]           resp,
    output logic [   LANES-1:0]                       lap
);

  localparam int LL = L / 3;
  localparam int R = (L - 1) / 2;
  localparam int H = (LL - 1) / 2;
  localparam int RP = R + ((WIN_ABOVE - R) % LANES);
  localparam int DELAY = (WIN_ABOVE - RP) / LANES;
  localparam int MULT = norm_mult(L);
  localparam int SHIFT = norm_shift(L);
  localparam int ACTIVE_LANES = (EVEN_ONLY && LANES == 2) ? 1 : LANES;

  localparam int SPAN_Y = LANES + RP + LL;
  localparam int SPAN_X = LANES + RP + R + 1;
  localparam int SPAN_D = LANES + RP + LL + 1;

  localparam int D_W = 20;

  // Strips and boxes keep only the bits of this filter's largest box sum, which is exact
  // because every box sum is a difference of them taken modulo 2^BOX_W
  localparam int BOX_W = $clog2(255 * (2 * LL - 1) * (2 * R + 1) + 1);
  localparam int N_W = 16;

  // Tap of column x_j + t for lane j
  function automatic int tap(input int lane, input int offset);
    return LANES - 1 - lane + RP - offset;
  endfunction

  // Strips
  // Strips. The beats of a row come on consecutive cycles, so the strips shift every
  // cycle. Only column -1 of strip_x is ever read for a valid response (at x = R), so
  // that one entry is cleared when a row starts and the rest carry old columns, which
  // reach invalid responses alone.
  logic [SPAN_Y-1:0][BOX_W-1:0] strip_yf;
  logic [SPAN_Y-1:0][BOX_W-1:0] strip_ym;
  logic [SPAN_X-1:0][BOX_W-1:0] strip_x;
  logic [SPAN_D-1:0][BOX_W-1:0] strip_top;
  logic [SPAN_D-1:0][BOX_W-1:0] strip_bot;

  always_ff @(posedge clk) begin
    for (int j = 0; j < LANES; j++) begin
      strip_yf[LANES-1-j]  <= BOX_W'(rows[WIN_ABOVE+R][j] - rows[WIN_ABOVE-R-1][j]);
      strip_ym[LANES-1-j]  <= BOX_W'(rows[WIN_ABOVE+H][j] - rows[WIN_ABOVE-H-1][j]);
      strip_x[LANES-1-j]   <= BOX_W'(rows[WIN_ABOVE+LL-1][j] - rows[WIN_ABOVE-LL][j]);
      strip_top[LANES-1-j] <= BOX_W'(rows[WIN_ABOVE-1][j] - rows[WIN_ABOVE-LL-1][j]);
      strip_bot[LANES-1-j] <= BOX_W'(rows[WIN_ABOVE+LL][j] - rows[WIN_ABOVE][j]);
    end
    for (int i = LANES; i < SPAN_Y; i++) begin
      strip_yf[i] <= strip_yf[i-LANES];
      strip_ym[i] <= strip_ym[i-LANES];
    end
    for (int i = LANES; i < SPAN_X; i++) begin
      strip_x[i] <= (i == LANES && first) ? '0 : strip_x[i-LANES];
    end
    for (int i = LANES; i < SPAN_D; i++) begin
      strip_top[i] <= strip_top[i-LANES];
      strip_bot[i] <= strip_bot[i-LANES];
    end
  end

  for (genvar j = 0; j < ACTIVE_LANES; j++) begin : g_lane
    // Box sums
    logic [BOX_W-1:0] box_yf;
    logic [BOX_W-1:0] box_ym;
    logic [BOX_W-1:0] box_xf;
    logic [BOX_W-1:0] box_xm;
    logic [BOX_W-1:0] box_tl;
    logic [BOX_W-1:0] box_tr;
    logic [BOX_W-1:0] box_bl;
    logic [BOX_W-1:0] box_br;

    always_ff @(posedge clk) begin
      box_yf <= strip_yf[tap(j, LL-1)] - strip_yf[tap(j, -LL)];
      box_ym <= strip_ym[tap(j, LL-1)] - strip_ym[tap(j, -LL)];
      box_xf <= strip_x[tap(j, R)] - strip_x[tap(j, -R-1)];
      box_xm <= strip_x[tap(j, H)] - strip_x[tap(j, -H-1)];
      box_tl <= strip_top[tap(j, -1)] - strip_top[tap(j, -LL-1)];
      box_tr <= strip_top[tap(j, LL)] - strip_top[tap(j, 0)];
      box_bl <= strip_bot[tap(j, -1)] - strip_bot[tap(j, -LL-1)];
      box_br <= strip_bot[tap(j, LL)] - strip_bot[tap(j, 0)];
    end

    // Second derivatives
    logic signed [D_W-1:0] d_xx;
    logic signed [D_W-1:0] d_yy;
    logic signed [D_W-1:0] d_xy;

    always_ff @(posedge clk) begin
      d_yy <= D_W'($signed({1'b0, box_yf})) - D_W'($signed({1'b0, box_ym})) * 3;
      d_xx <= D_W'($signed({1'b0, box_xf})) - D_W'($signed({1'b0, box_xm})) * 3;
      d_xy <= D_W'($signed(
          {1'b0, box_tl}
      )) + D_W'($signed(
          {1'b0, box_br}
      )) - D_W'($signed(
          {1'b0, box_tr}
      )) - D_W'($signed(
          {1'b0, box_bl}
      ));
    end

    // Area normalization, the product split in two stages
    logic signed [N_W-1:0] n_xx;
    logic signed [N_W-1:0] n_yy;
    logic signed [N_W-1:0] n_xy;

    bs_det_norm #(
        .MULT (MULT),
        .SHIFT(SHIFT)
    ) u_norm_xx (
        .clk(clk),
        .d  (d_xx),
        .n  (n_xx)
    );

    bs_det_norm #(
        .MULT (MULT),
        .SHIFT(SHIFT)
    ) u_norm_yy (
        .clk(clk),
        .d  (d_yy),
        .n  (n_yy)
    );

    bs_det_norm #(
        .MULT (MULT),
        .SHIFT(SHIFT)
    ) u_norm_xy (
        .clk(clk),
        .d  (d_xy),
        .n  (n_xy)
    );

    // Determinant and Laplacian sign
    logic signed [ 2*N_W-1:0] p_xxyy;
    logic signed [ 2*N_W-1:0] p_xxyy_q1;
    logic signed [ 2*N_W-1:0] p_xxyy_q2;
    logic signed [  N_W+10:0] w_prod;
    logic signed [   N_W-1:0] w_xy;
    logic signed [ 2*N_W-1:0] p_ww;
    logic        [       3:0] lap_pipe;
    logic signed [RESP_W-1:0] resp_lane;

    always_ff @(posedge clk) begin
      p_xxyy <= n_xx * n_yy;
      w_prod <= n_xy * $signed((N_W + 11)'(934));
      lap_pipe[0] <= ($signed({n_xx[N_W-1], n_xx}) + $signed({n_yy[N_W-1], n_yy})) < 0;
      p_xxyy_q1 <= p_xxyy;
      w_xy <= N_W'((w_prod + (N_W + 11)'(512)) >>> 10);
      lap_pipe[1] <= lap_pipe[0];
      p_xxyy_q2 <= p_xxyy_q1;
      p_ww <= w_xy * w_xy;
      lap_pipe[2] <= lap_pipe[1];
      resp_lane <= p_xxyy_q2 - p_ww;
      lap_pipe[3] <= lap_pipe[2];
    end

    // Column alignment
    logic [DELAY:0][RESP_W:0] align;

    always_ff @(posedge clk) begin
      align[0] <= {lap_pipe[3], resp_lane};
    end

    for (genvar i = 1; i <= DELAY; i++) begin : g_delay
      always_ff @(posedge clk) begin
        align[i] <= align[i-1];
      end
    end

    assign resp[j] = align[DELAY][RESP_W-1:0];
    assign lap[j]  = align[DELAY][RESP_W];
  end

  for (genvar j = ACTIVE_LANES; j < LANES; j++) begin : g_idle_lane
    assign resp[j] = '0;
    assign lap[j]  = 1'b0;
  end

endmodule
