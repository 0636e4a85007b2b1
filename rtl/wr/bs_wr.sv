module bs_wr
  import bs_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int NUM_ENGINES = 3,
    parameter int AXI_ADDR_W = 40,
    parameter int AXI_ID_W = 2
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  bs_cfg_t     [NUM_STREAMS-1:0][1:0]      cfg,
    input  logic        [NUM_STREAMS-1:0][EPOCH_W-1:0] out_epoch,
    input  logic                                    halt,
    output logic                                    idle,
    bs_rec_if.dst                                   rec[NUM_ENGINES],
    bs_credit_if.src                                credit,
    input  logic        [NUM_STREAMS-1:0]           cons_wr,
    input  logic        [NUM_STREAMS-1:0][RING_IDX_W-1:0] cons_wr_idx,
    input  logic        [NUM_STREAMS-1:0][EPOCH_W-1:0] cons_wr_epoch,
    output logic        [NUM_STREAMS-1:0][RING_IDX_W-1:0] prod_idx,
    output logic        [NUM_STREAMS-1:0][RING_IDX_W-1:0] cons_idx,
    output logic        [NUM_STREAMS-1:0][EPOCH_W-1:0] ring_epoch,
    output bs_resolve_t                             resolve,
    output logic        [NUM_STREAMS-1:0]           ring_full_evt,
    output logic        [NUM_STREAMS-1:0]           ring_thresh,
    output logic        [NUM_STREAMS-1:0]           out_error,
    output logic                                    awvalid,
    input  logic                                    awready,
    output logic        [AXI_ID_W-1:0]              awid,
    output logic        [AXI_ADDR_W-1:0]            awaddr,
    output logic        [7:0]                       awlen,
    output logic        [2:0]                       awsize,
    output logic        [1:0]                       awburst,
    output logic                                    awlock,
    output logic        [3:0]                       awcache,
    output logic        [2:0]                       awprot,
    output logic        [3:0]                       awqos,
    output logic                                    wvalid,
    input  logic                                    wready,
    output logic        [AXI_DATA_W-1:0]            wdata,
    output logic        [AXI_STRB_W-1:0]            wstrb,
    output logic                                    wlast,
    input  logic                                    bvalid,
    output logic                                    bready,
    input  logic        [AXI_ID_W-1:0]              bid,
    input  logic        [1:0]                       bresp
);
  assign idle = 1'b1;
  assign credit.release_valid = '0;
  assign credit.release_slot = '0;
  assign credit.ring_fill = '0;
  assign credit.out_halted = '0;
  assign prod_idx = '0;
  assign cons_idx = '0;
  assign ring_epoch = '0;
  assign resolve = '0;
  assign ring_full_evt = '0;
  assign ring_thresh = '0;
  assign out_error = '0;
  assign awvalid = 1'b0;
  assign awid = '0;
  assign awaddr = '0;
  assign awlen = '0;
  assign awsize = '0;
  assign awburst = '0;
  assign awlock = 1'b0;
  assign awcache = '0;
  assign awprot = '0;
  assign awqos = '0;
  assign wvalid = 1'b0;
  assign wdata = '0;
  assign wstrb = '0;
  assign wlast = 1'b0;
  assign bready = rst_n;
endmodule
