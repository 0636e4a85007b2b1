// Suppression hold seen on every detector response interface, bound into bs_resp_if
module bs_tb_hold_probe (
    input logic hold
);
  always @(posedge tb_top.clk) begin
    if (tb_top.sys_if.rst_n === 1'b1 && hold === 1'b1) bs_tb_pkg::nms_hold_cycles++;
  end

  always @(posedge hold) bs_tb_pkg::nms_hold_raised++;
endmodule

bind bs_resp_if bs_tb_hold_probe u_hold_probe (.hold(hold));
