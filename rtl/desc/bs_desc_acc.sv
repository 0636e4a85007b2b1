// Response datapath of the descriptor unit. Each Haar pair is rotated into the point's
// frame, weighted for the (at most four) subregions that hold its sample and added into
// their sums. The sums sit in four slots by subregion row and column parity, because
// one sample never falls in two subregions of the same parity. The products and the sums
// are separate modules so that each can be laid out on its own.
module bs_desc_acc
  import bs_pkg::*;
  import bs_desc_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         in_valid,
    input  logic        [ 2*HAARI_W-1:0]                 in_data,
    input  logic        [DESC_POS_W-1:0]                 in_row,
    input  logic        [DESC_POS_W-1:0]                 in_col,
    input  logic signed [    TRIG_W-1:0]                 in_cos,
    input  logic signed [    TRIG_W-1:0]                 in_sin,
    input  logic        [           3:0]                 read_region,
    output logic        [           3:0][DESC_SUM_W-1:0] read_sums,
    output logic                                         last_add,
    output logic                                         busy
);
  localparam int SLOTS = 4;

  logic                                 contrib_valid;
  logic                                 contrib_last;
  logic [SLOTS-1:0][DESC_CONTRIB_W-1:0] contrib_x;
  logic [SLOTS-1:0][DESC_CONTRIB_W-1:0] contrib_y;
  logic [SLOTS-1:0]                     contrib_active;
  logic [SLOTS-1:0]                     contrib_row_high;
  logic [SLOTS-1:0]                     contrib_col_high;
  logic [SLOTS-1:0]                     contrib_first;

  // Rotation, weights and weighted contributions
  bs_desc_acc_prod u_prod (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_data     (in_data),
      .in_row      (in_row),
      .in_col      (in_col),
      .in_cos      (in_cos),
      .in_sin      (in_sin),
      .out_valid   (contrib_valid),
      .out_last    (contrib_last),
      .out_x       (contrib_x),
      .out_y       (contrib_y),
      .out_active  (contrib_active),
      .out_row_high(contrib_row_high),
      .out_col_high(contrib_col_high),
      .out_first   (contrib_first),
      .busy        (busy)
  );

  // Sums and readout
  bs_desc_acc_sum u_sum (
      .clk        (clk),
      .in_valid   (contrib_valid),
      .in_last    (contrib_last),
      .in_x       (contrib_x),
      .in_y       (contrib_y),
      .in_active  (contrib_active),
      .in_row_high(contrib_row_high),
      .in_col_high(contrib_col_high),
      .in_first   (contrib_first),
      .read_region(read_region),
      .read_sums  (read_sums),
      .last_add   (last_add)
  );
endmodule
