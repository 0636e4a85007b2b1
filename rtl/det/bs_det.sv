module bs_det
  import bs_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int MAX_WIDTH = 1280,
    parameter int MAX_HEIGHT = 800,
    parameter bit OCTAVE2_EN = 1'b1,
    parameter int DET_LANES = 2
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  bs_cfg_t [NUM_STREAMS-1:0][1:0]      cfg,
    bs_lb_if.det                                lb[NUM_STREAMS],
    bs_resp_if.src                              resp,
    output logic [NUM_STREAMS-1:0]              overrun
);
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_lb
    assign lb[k].rd_en = 1'b0;
    assign lb[k].rd_word = '0;
  end
  assign resp.valid = 1'b0;
  assign resp.stream = '0;
  assign resp.y = '0;
  assign resp.x = '0;
  assign resp.eol = 1'b0;
  assign resp.resp = '0;
  assign resp.lap = '0;
  assign resp.ok = '0;
  assign resp.tok_valid = 1'b0;
  assign resp.tok = '0;
  assign overrun = '0;
endmodule
