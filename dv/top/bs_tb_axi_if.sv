// Testbench side of the AXI4 write manager
interface bs_tb_axi_if (
    input logic clk
);
  logic         awvalid;
  logic         awready;
  logic [  1:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awlock;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic [  3:0] awqos;
  logic         wvalid;
  logic         wready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [  1:0] bid;
  logic [  1:0] bresp;
endinterface
