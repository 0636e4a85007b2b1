// Sub-pixel solve of the 3x3 Hessian system, one entry a clock, 24 stages. The cofactor
// half scales the system, forms its cofactors and multiplies them into the products of
// the determinant and numerators (stages 1 to 9), and the quotient half sums those
// products and divides them (stages 10 to 24). The two halves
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

  localparam int P_W = 32;

  logic                              cof_valid;
  bs_nms_meta_t                      cof_meta;
  logic         [POS_W-1:0]          cof_x;
  logic         [POS_W-1:0]          cof_y;
  logic         [      2:0][P_W-1:0] cof_det_prod;
  logic         [2:0][2:0][P_W-1:0]  cof_num_prod;

  // Stages 1 to 9
  bs_nms_solve_cof u_cof (
      .clk      (clk),
      .rst_n    (rst_n),
      .ent      (ent),
      .ent_valid(ent_valid),
      .out_valid(cof_valid),
      .out_meta (cof_meta),
      .out_x    (cof_x),
      .out_y    (cof_y),
      .out_det_prod(cof_det_prod),
      .out_num_prod(cof_num_prod)
  );

  // Stages 10 to 24
  bs_nms_solve_quot u_quot (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (cof_valid),
      .in_meta   (cof_meta),
      .in_x      (cof_x),
      .in_y      (cof_y),
      .in_det_prod(cof_det_prod),
      .in_num_prod(cof_num_prod),
      .out_valid (out_valid),
      .out_meta  (out_meta),
      .out_accept(out_accept),
      .out_x     (out_x),
      .out_y     (out_y),
      .out_sigma (out_sigma)
  );

endmodule
