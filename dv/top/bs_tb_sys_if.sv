// Clock, reset, interrupts and the cycle count seen by the testbench
interface bs_tb_sys_if (
    input logic clk
);
  logic                  rst_n;
  logic            [3:0] irq;
  longint unsigned       cycle;

  always @(posedge clk) cycle <= cycle + 1;

  initial cycle = 0;
endinterface
