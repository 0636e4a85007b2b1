module bs_sched
  import bs_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int NUM_ENGINES = 3,
    parameter bit ORIENT_EN = 1'b1,
    parameter bit OCTAVE2_EN = 1'b1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  bs_cfg_t     [NUM_STREAMS-1:0][1:0]   cfg,
    input  logic                                 halt,
    bs_q_if.dst                                  q[NUM_STREAMS],
    bs_wm_if.mon                                 wm[NUM_STREAMS],
    bs_disp_if.sched                             disp[NUM_ENGINES],
    bs_credit_if.dst                             credit,
    bs_claim_if.src                              claim,
    input  bs_resolve_t [NUM_ENGINES-1:0]        eng_resolve,
    input  bs_resolve_t                          wr_resolve,
    output bs_resolve_t [NUM_STREAMS-1:0]        resolve,
    output logic        [NUM_STREAMS-1:0][EPOCH_W-1:0] out_epoch,
    output logic        [NUM_STREAMS-1:0]        frame_done,
    output logic                                 idle
);
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_q
    assign q[k].pop = '0;
  end
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_disp
    assign disp[e].valid = 1'b0;
    assign disp[e].point = '0;
    assign disp[e].upright = 1'b0;
    assign disp[e].slot = '0;
  end
  assign claim.valid = '0;
  assign claim.owner = '0;
  assign resolve = '0;
  assign out_epoch = '0;
  assign frame_done = '0;
  assign idle = 1'b1;
endmodule
