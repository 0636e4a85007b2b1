module bs_norm
  import bs_pkg::*;
#(
    parameter int ENGINE_ID = 0
) (
    input  logic clk,
    input  logic rst_n,
    bs_vec_if.dst vec,
    bs_rec_if.src rec,
    output logic busy
);
  assign rec.valid = 1'b0;
  assign rec.beat = '0;
  assign rec.data = '0;
  assign rec.stream = '0;
  assign rec.frame = '0;
  assign rec.epoch = '0;
  assign rec.slot = '0;
  assign busy = 1'b0;
endmodule
