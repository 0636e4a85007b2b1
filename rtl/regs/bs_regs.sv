module bs_regs
  import bs_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int NUM_ENGINES = 3,
    parameter int MAX_WIDTH = 1280,
    parameter int MAX_HEIGHT = 800,
    parameter bit ORIENT_EN = 1'b1,
    parameter bit OCTAVE2_EN = 1'b1,
    parameter int DET_LANES = 2,
    parameter int QUEUE_DEPTH = 16
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    psel,
    input  logic                                    penable,
    input  logic                                    pwrite,
    input  logic        [APB_ADDR_W-1:0]            paddr,
    input  logic        [APB_DATA_W-1:0]            pwdata,
    input  logic        [3:0]                       pstrb,
    input  logic        [2:0]                       pprot,
    output logic        [APB_DATA_W-1:0]            prdata,
    output logic                                    pready,
    output logic                                    pslverr,
    output bs_cfg_t     [NUM_STREAMS-1:0][1:0]      cfg,
    output logic        [NUM_STREAMS-1:0]           arm_pending,
    input  logic        [NUM_STREAMS-1:0]           epoch_switch,
    input  logic        [NUM_STREAMS-1:0][EPOCH_W-1:0] in_epoch,
    input  logic        [NUM_STREAMS-1:0][EPOCH_W-1:0] out_epoch,
    output logic                                    halt,
    input  logic                                    sched_idle,
    input  logic                                    wr_idle,
    output logic        [NUM_STREAMS-1:0]           cons_wr,
    output logic        [NUM_STREAMS-1:0][RING_IDX_W-1:0] cons_wr_idx,
    output logic        [NUM_STREAMS-1:0][EPOCH_W-1:0] cons_wr_epoch,
    input  logic        [NUM_STREAMS-1:0][RING_IDX_W-1:0] prod_idx,
    input  logic        [NUM_STREAMS-1:0][RING_IDX_W-1:0] cons_idx,
    input  logic        [NUM_STREAMS-1:0][EPOCH_W-1:0] ring_epoch,
    input  bs_iig_evt_t [NUM_STREAMS-1:0]           iig_evt,
    input  logic        [NUM_STREAMS-1:0]           det_overrun,
    input  bs_adm_evt_t [NUM_STREAMS-1:0]           adm_evt,
    input  logic        [NUM_STREAMS-1:0][RESP_W-1:0] threshold,
    input  bs_resolve_t [NUM_STREAMS-1:0]           sched_resolve,
    input  bs_resolve_t [NUM_ENGINES-1:0]           eng_resolve,
    input  bs_resolve_t                             wr_resolve,
    input  logic        [NUM_STREAMS-1:0]           frame_done,
    input  logic        [NUM_STREAMS-1:0]           ring_full_evt,
    input  logic        [NUM_STREAMS-1:0]           ring_thresh,
    input  logic        [NUM_STREAMS-1:0]           out_error,
    input  logic        [NUM_ENGINES-1:0]           eng_busy,
    output logic        [NUM_STREAMS-1:0]           irq
);
  assign prdata = '0;
  assign pready = rst_n;
  assign pslverr = 1'b0;
  assign cfg = '0;
  assign arm_pending = '0;
  assign halt = 1'b0;
  assign cons_wr = '0;
  assign cons_wr_idx = '0;
  assign cons_wr_epoch = '0;
  assign irq = '0;
endmodule
