// Checker of the writer's flop FIFOs: no push when full, no pop when empty.
module bs_wr_fifo_sva #(
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic               empty,
    input logic               full,
    input logic [COUNT_W-1:0] count
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && full |-> pop);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);

endmodule

bind bs_wr_fifo bs_wr_fifo_sva #(
    .DEPTH(DEPTH)
) u_bs_wr_fifo_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full),
    .count(count)
);
