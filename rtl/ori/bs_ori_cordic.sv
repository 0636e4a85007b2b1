// Vectoring CORDIC, one iteration per stage. The input is first folded into the right
// half plane, then every stage turns the vector towards the x axis and adds its step to
// the angle. With COMPANION set, a second vector starting on the x axis takes the
// opposite turns, so it ends at the cosine and sine of the angle found.
module bs_ori_cordic
  import bs_ori_pkg::*;
  import bs_ori_tables_pkg::*;
#(
    parameter int IN_W = BIN_CORDIC_IN_W,
    parameter int CW = BIN_CORDIC_W,
    parameter bit COMPANION = 1'b0,
    parameter int PAYLOAD_W = 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic signed [       IN_W-1:0] in_x,
    input  logic signed [       IN_W-1:0] in_y,
    input  logic        [  PAYLOAD_W-1:0] in_payload,
    output logic                          out_valid,
    output logic        [   ZANGLE_W-1:0] out_angle,
    output logic signed [COMPANION_W-1:0] out_cos,
    output logic signed [COMPANION_W-1:0] out_sin,
    output logic        [  PAYLOAD_W-1:0] out_payload
);

  localparam int STAGES = CORDIC_ITER + 1;
  localparam logic [ZANGLE_W-1:0] HALF_TURN = ZANGLE_W'(1 << (ZANGLE_W - 1));

  logic                          valid  [STAGES];
  logic signed [         CW-1:0] x      [STAGES];
  logic signed [         CW-1:0] y      [STAGES];
  logic        [   ZANGLE_W-1:0] z      [STAGES];
  logic signed [COMPANION_W-1:0] cx     [STAGES];
  logic signed [COMPANION_W-1:0] cy     [STAGES];
  logic        [  PAYLOAD_W-1:0] payload[STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < STAGES; s++) begin
        valid[s] <= 1'b0;
      end
    end else begin
      valid[0] <= in_valid;
      for (int s = 1; s < STAGES; s++) begin
        valid[s] <= valid[s-1];
      end
    end
  end

  // Fold into the right half plane
  always_ff @(posedge clk) begin
    payload[0] <= in_payload;
    if (in_x < 0) begin
      x[0]  <= -CW'(in_x);
      y[0]  <= -CW'(in_y);
      z[0]  <= HALF_TURN;
      cx[0] <= -COMPANION_W'(COMPANION_START);
    end else begin
      x[0]  <= CW'(in_x);
      y[0]  <= CW'(in_y);
      z[0]  <= '0;
      cx[0] <= COMPANION_W'(COMPANION_START);
    end
    cy[0] <= '0;
  end

  // Iterations
  for (genvar i = 0; i < CORDIC_ITER; i++) begin : g_iter
    always_ff @(posedge clk) begin
      payload[i+1] <= payload[i];
      if (y[i] >= 0) begin
        x[i+1]  <= x[i] + (y[i] >>> i);
        y[i+1]  <= y[i] - (x[i] >>> i);
        z[i+1]  <= z[i] + ATAN_STEP[i];
        cx[i+1] <= cx[i] - (cy[i] >>> i);
        cy[i+1] <= cy[i] + (cx[i] >>> i);
      end else begin
        x[i+1]  <= x[i] - (y[i] >>> i);
        y[i+1]  <= y[i] + (x[i] >>> i);
        z[i+1]  <= z[i] - ATAN_STEP[i];
        cx[i+1] <= cx[i] + (cy[i] >>> i);
        cy[i+1] <= cy[i] - (cx[i] >>> i);
      end
    end
  end

  assign out_valid   = valid[STAGES-1];
  assign out_angle   = z[STAGES-1];
  assign out_payload = payload[STAGES-1];

  if (COMPANION) begin : g_companion
    assign out_cos = cx[STAGES-1];
    assign out_sin = cy[STAGES-1];
  end else begin : g_no_companion
    assign out_cos = '0;
    assign out_sin = '0;
  end

endmodule
