// Checks on the suppression queue: it never overflows.
module bs_nms_sva #(
    parameter int DEPTH = 1024,
    parameter int PTR_W = 10
) (
    input logic           clk,
    input logic           rst_n,
    input logic [PTR_W:0] count,
    input logic           first_valid,
    input logic           second_valid,
    input logic           head_valid
);

  assert property (@(posedge clk) disable iff (!rst_n) count <= (PTR_W + 1)'(DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n)
      (PTR_W + 2)'(count) + (PTR_W + 2)'(first_valid) + (PTR_W + 2)'(second_valid)
      <= (PTR_W + 2)'(DEPTH) + (PTR_W + 2)'(head_valid));

endmodule

bind bs_nms_fifo bs_nms_sva #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .count       (count),
    .first_valid (first_valid),
    .second_valid(second_valid),
    .head_valid  (head_valid)
);
