module bs_msr
  import bs_pkg::*;
#(
    parameter int MAX_WIDTH = 1280,
    parameter int MAX_HEIGHT = 800,
    parameter bit OCTAVE2_EN = 1'b1
) (
    input  logic          clk,
    input  logic          rst_n,
    input  bs_cfg_t [1:0] cfg,
    bs_int_if.dst         int_i,
    bs_wm_if.src          wm,
    bs_srd_if.store       sii_rd[NUM_SCALES],
    bs_srd_if.store       haar_rd[NUM_SCALES]
);
  assign wm.sii_any = '0;
  assign wm.sii_newest = '0;
  assign wm.sii_oldest = '0;
  assign wm.haar_any = '0;
  assign wm.haar_newest = '0;
  assign wm.haar_oldest = '0;
  assign wm.haar_age = '0;
  assign wm.fbase_valid = '0;
  assign wm.fbase = '0;
  assign wm.closed = '0;
  assign wm.last_seq = '0;
  for (genvar s = 0; s < NUM_SCALES; s++) begin : g_rd
    assign sii_rd[s].rsp_valid = 1'b0;
    assign sii_rd[s].rsp_row_ok = '0;
    assign sii_rd[s].rsp_data = '0;
    assign haar_rd[s].rsp_valid = 1'b0;
    assign haar_rd[s].rsp_row_ok = '0;
    assign haar_rd[s].rsp_data = '0;
  end
endmodule
