// Sub-pixel solve of the 3x3 Hessian system, one entry a clock, 24 stages. The cofactor
// half scales the system and forms its cofactors (stages 1 to 8), and the quotient half
// forms the determinant and numerators and divides them (stages 9 to 24). The two halves
// are separate modules so that each can be laid out on its own. Each half carries the
// entry's position and the fields that bs_nms reads through its own stages.
module bs_nms_solve
  import bs_pkg::*;
  import bs_nms_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  bs_nms_ent_t                ent,
    input  logic                       ent_valid,
    output bs_nms_meta_t               out_meta,
    output logic                       out_valid,
    output logic                       out_accept,
    output logic         [COORD_W-1:0] out_x,
    output logic         [COORD_W-1:0] out_y,
    output logic         [SIGMA_W-1:0] out_sigma
);

  localparam int V_W = 16;

  logic                              cof_valid;
  bs_nms_meta_t                      cof_meta;
  logic         [POS_W-1:0]          cof_x;
  logic         [POS_W-1:0]          cof_y;
  logic         [      5:0][V_W-1:0] cof_mat;
  logic         [      2:0][V_W-1:0] cof_rhs;
  logic         [      5:0][V_W-1:0] cof_cof;

  // Stages 1 to 8
  bs_nms_solve_cof u_cof (
      .clk      (clk),
      .rst_n    (rst_n),
      .ent      (ent),
      .ent_valid(ent_valid),
      .out_valid(cof_valid),
      .out_meta (cof_meta),
      .out_x    (cof_x),
      .out_y    (cof_y),
      .out_mat  (cof_mat),
      .out_rhs  (cof_rhs),
      .out_cof  (cof_cof)
  );

  // Stages 9 to 24
  bs_nms_solve_quot u_quot (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (cof_valid),
      .in_meta   (cof_meta),
      .in_x      (cof_x),
      .in_y      (cof_y),
      .in_mat    (cof_mat),
      .in_rhs    (cof_rhs),
      .in_cof    (cof_cof),
      .out_valid (out_valid),
      .out_meta  (out_meta),
      .out_accept(out_accept),
      .out_x     (out_x),
      .out_y     (out_y),
      .out_sigma (out_sigma)
  );

endmodule
