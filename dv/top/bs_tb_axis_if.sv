// Testbench side of one camera port
interface bs_tb_axis_if (
    input logic clk
);
  logic       tvalid;
  logic       tready;
  logic [7:0] tdata;
  logic       tuser;
  logic       tlast;
endinterface
