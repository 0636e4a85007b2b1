// Multi-scaled store of one stream. The integral stream is registered once and fanned
// out to one store per scale, each with an SII ring, a Haar ring and its watermarks.
module bs_msr
  import bs_pkg::*;
  import bs_msr_pkg::*;
#(
    parameter int MAX_WIDTH  = 1280,
    // Rows are counted and numbered without a height limit, so the height sets no size.
    /* verilator lint_off UNUSEDPARAM */
    parameter int MAX_HEIGHT = 800,
    /* verilator lint_on UNUSEDPARAM */
    parameter bit OCTAVE2_EN = 1'b1
) (
    input logic                 clk,
    input logic                 rst_n,
    input bs_cfg_t        [1:0] cfg,
          bs_int_if.dst         int_i,
          bs_wm_if.src          wm,
          bs_srd_if.store       sii_rd [NUM_SCALES],
          bs_srd_if.store       haar_rd[NUM_SCALES]
);

  localparam int BUILT_SCALES = OCTAVE2_EN ? NUM_SCALES : 2;

  // Input register and frame geometry
  logic              in_valid;
  logic [ POS_W-1:0] in_x;
  logic [ POS_W-1:0] in_y;
  logic [ SII_W-1:0] in_value;
  logic              in_sof;
  logic              in_eof;
  logic [FTAG_W-1:0] in_frame;
  logic [ POS_W-1:0] width;
  logic [ POS_W-1:0] height;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_sof   <= 1'b0;
      in_eof   <= 1'b0;
    end else begin
      in_valid <= int_i.valid;
      in_sof   <= int_i.tok_valid && !int_i.tok.eof;
      in_eof   <= int_i.tok_valid && int_i.tok.eof;
    end
  end

  always_ff @(posedge clk) begin
    in_x <= int_i.x;
    in_y <= int_i.y;
    in_value <= int_i.value;
    if (int_i.tok_valid) begin
      in_frame <= int_i.tok.frame;
    end
    if (int_i.tok_valid && !int_i.tok.eof) begin
      width  <= cfg[int_i.tok.epoch[0]].width;
      height <= cfg[int_i.tok.epoch[0]].height;
    end
  end

  // Stores
  for (genvar s = 0; s < NUM_SCALES; s++) begin : g_scale
    if (s < BUILT_SCALES) begin : g_on
      bs_msr_scale #(
          .S0       (s + 2),
          .MAX_WIDTH(MAX_WIDTH)
      ) u_scale (
          .clk        (clk),
          .rst_n      (rst_n),
          .in_valid   (in_valid),
          .in_x       (in_x),
          .in_y       (in_y),
          .in_value   (in_value),
          .in_sof     (in_sof),
          .in_eof     (in_eof),
          .in_frame   (in_frame),
          .width      (width),
          .height     (height),
          .sii_any    (wm.sii_any[s]),
          .sii_newest (wm.sii_newest[s]),
          .sii_oldest (wm.sii_oldest[s]),
          .haar_any   (wm.haar_any[s]),
          .haar_newest(wm.haar_newest[s]),
          .haar_oldest(wm.haar_oldest[s]),
          .haar_age   (wm.haar_age[s]),
          .fbase_valid(wm.fbase_valid[s]),
          .fbase      (wm.fbase[s]),
          .closed     (wm.closed[s]),
          .last_seq   (wm.last_seq[s]),
          .sii_rd     (sii_rd[s]),
          .haar_rd    (haar_rd[s])
      );
    end else begin : g_off
      assign wm.sii_any[s] = 1'b0;
      assign wm.sii_newest[s] = '0;
      assign wm.sii_oldest[s] = '0;
      assign wm.haar_any[s] = 1'b0;
      assign wm.haar_newest[s] = '0;
      assign wm.haar_oldest[s] = '0;
      assign wm.haar_age[s] = '0;
      assign wm.fbase_valid[s] = '0;
      assign wm.fbase[s] = '0;
      assign wm.closed[s] = '0;
      assign wm.last_seq[s] = '0;
      assign sii_rd[s].rsp_valid = 1'b0;
      assign sii_rd[s].rsp_row_ok = '0;
      assign sii_rd[s].rsp_data = '0;
      assign haar_rd[s].rsp_valid = 1'b0;
      assign haar_rd[s].rsp_row_ok = '0;
      assign haar_rd[s].rsp_data = '0;
    end
  end

endmodule
