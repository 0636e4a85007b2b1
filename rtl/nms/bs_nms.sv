module bs_nms
  import bs_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int MAX_WIDTH = 1280,
    parameter int MAX_HEIGHT = 800,
    parameter bit OCTAVE2_EN = 1'b1,
    parameter int DET_LANES = 2
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  bs_cfg_t [NUM_STREAMS-1:0][1:0] cfg,
    bs_resp_if.dst                         resp,
    bs_th_if.dst                           th[NUM_STREAMS],
    bs_cand_if.src                         cand[NUM_STREAMS]
);
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_cand
    assign cand[k].valid = 1'b0;
    assign cand[k].cand = '0;
    assign cand[k].tok_valid = 1'b0;
    assign cand[k].tok = '0;
  end
endmodule
