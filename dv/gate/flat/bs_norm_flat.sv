// bs_norm with its interface ports flattened under the names the netlist gives them
module bs_norm_flat
  import bs_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          \vec.valid ,
    input  logic [                   3:0] \vec.beat ,
    input  logic [    4*DESC_SUM_W-1:0]   \vec.sums ,
    input  logic [$bits(bs_point_t)-1:0]  \vec.point ,
    input  logic [          SLOT_W-1:0]   \vec.slot ,
    input  logic                          \vec.upright ,
    input  logic [         ANGLE_W-1:0]   \vec.angle ,
    output logic                          \rec.valid ,
    output logic [          BEAT_W-1:0]   \rec.beat ,
    output logic [      AXI_DATA_W-1:0]   \rec.data ,
    output logic [        STREAM_W-1:0]   \rec.stream ,
    output logic [          FTAG_W-1:0]   \rec.frame ,
    output logic [         EPOCH_W-1:0]   \rec.epoch ,
    output logic [          SLOT_W-1:0]   \rec.slot ,
    output logic                          busy
);

  bs_vec_if vec ();
  bs_rec_if rec ();

  assign vec.valid = \vec.valid ;
  assign vec.beat = \vec.beat ;
  assign vec.sums = \vec.sums ;
  assign vec.point = \vec.point ;
  assign vec.slot = \vec.slot ;
  assign vec.upright = \vec.upright ;
  assign vec.angle = \vec.angle ;
  assign \rec.valid = rec.valid;
  assign \rec.beat = rec.beat;
  assign \rec.data = rec.data;
  assign \rec.stream = rec.stream;
  assign \rec.frame = rec.frame;
  assign \rec.epoch = rec.epoch;
  assign \rec.slot = rec.slot;

  bs_norm u_norm (
      .clk  (clk),
      .rst_n(rst_n),
      .vec  (vec),
      .rec  (rec),
      .busy (busy)
  );

endmodule
