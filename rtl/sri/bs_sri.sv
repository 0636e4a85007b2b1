module bs_sri
  import bs_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int NUM_ENGINES = 3,
    parameter bit OCTAVE2_EN = 1'b1
) (
    input logic  clk,
    input logic  rst_n,
    bs_claim_if.dst claim,
    bs_smp_if.sri ori_lane[NUM_ENGINES],
    bs_smp_if.sri desc_lane[NUM_ENGINES],
    bs_srd_if.rd  sii_rd[NUM_STREAMS*NUM_SCALES],
    bs_srd_if.rd  haar_rd[NUM_STREAMS*NUM_SCALES]
);
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_lane
    assign ori_lane[e].rsp_valid = 1'b0;
    assign ori_lane[e].rsp_ok = 1'b0;
    assign ori_lane[e].rsp_last = 1'b0;
    assign ori_lane[e].rsp_data = '0;
    assign desc_lane[e].rsp_valid = 1'b0;
    assign desc_lane[e].rsp_ok = 1'b0;
    assign desc_lane[e].rsp_last = 1'b0;
    assign desc_lane[e].rsp_data = '0;
  end
  for (genvar i = 0; i < NUM_STREAMS * NUM_SCALES; i++) begin : g_store
    assign sii_rd[i].req_valid = 1'b0;
    assign sii_rd[i].req_frame = '0;
    assign sii_rd[i].req_row = '0;
    assign sii_rd[i].req_col = '0;
    assign haar_rd[i].req_valid = 1'b0;
    assign haar_rd[i].req_frame = '0;
    assign haar_rd[i].req_row = '0;
    assign haar_rd[i].req_col = '0;
  end
endmodule
