// bs_msr_scale with its read ports flattened under the names the netlist gives them, and
// the interface's default data width
module bs_msr_scale_flat
  import bs_pkg::*;
  import bs_msr_pkg::*;
#(
    parameter int S0 = 2,
    parameter int MAX_WIDTH = 320,
    localparam int DATA_W = 28,
    localparam int ROW_W = SCOORD_W - FRAC_W
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  logic [POS_W-1:0]                  in_x,
    input  logic [POS_W-1:0]                  in_y,
    input  logic [SII_W-1:0]                  in_value,
    input  logic                              in_sof,
    input  logic                              in_eof,
    input  logic [FTAG_W-1:0]                 in_frame,
    input  logic [POS_W-1:0]                  width,
    input  logic [POS_W-1:0]                  height,
    output logic                              sii_any,
    output logic [ROWSEQ_W-1:0]               sii_newest,
    output logic [ROWSEQ_W-1:0]               sii_oldest,
    output logic                              haar_any,
    output logic [ROWSEQ_W-1:0]               haar_newest,
    output logic [ROWSEQ_W-1:0]               haar_oldest,
    output logic [MSR_AGE_W-1:0]              haar_age,
    output logic [3:0]                        fbase_valid,
    output logic [4*ROWSEQ_W-1:0]             fbase,
    output logic [3:0]                        closed,
    output logic [4*ROWSEQ_W-1:0]             last_seq,
    input  logic                              \sii_rd.req_valid ,
    input  logic [FTAG_W-1:0]                 \sii_rd.req_frame ,
    input  logic [ROW_W-1:0]                  \sii_rd.req_row ,
    input  logic [ROW_W-1:0]                  \sii_rd.req_col ,
    output logic                              \sii_rd.rsp_valid ,
    output logic [1:0]                        \sii_rd.rsp_row_ok ,
    output logic [4*DATA_W-1:0]               \sii_rd.rsp_data ,
    input  logic                              \haar_rd.req_valid ,
    input  logic [FTAG_W-1:0]                 \haar_rd.req_frame ,
    input  logic [ROW_W-1:0]                  \haar_rd.req_row ,
    input  logic [ROW_W-1:0]                  \haar_rd.req_col ,
    output logic                              \haar_rd.rsp_valid ,
    output logic [1:0]                        \haar_rd.rsp_row_ok ,
    output logic [4*DATA_W-1:0]               \haar_rd.rsp_data
);

  bs_srd_if sii_rd ();
  bs_srd_if haar_rd ();

  assign sii_rd.req_valid = \sii_rd.req_valid ;
  assign sii_rd.req_frame = \sii_rd.req_frame ;
  assign sii_rd.req_row = \sii_rd.req_row ;
  assign sii_rd.req_col = \sii_rd.req_col ;
  assign \sii_rd.rsp_valid = sii_rd.rsp_valid;
  assign \sii_rd.rsp_row_ok = sii_rd.rsp_row_ok;
  assign \sii_rd.rsp_data = sii_rd.rsp_data;
  assign haar_rd.req_valid = \haar_rd.req_valid ;
  assign haar_rd.req_frame = \haar_rd.req_frame ;
  assign haar_rd.req_row = \haar_rd.req_row ;
  assign haar_rd.req_col = \haar_rd.req_col ;
  assign \haar_rd.rsp_valid = haar_rd.rsp_valid;
  assign \haar_rd.rsp_row_ok = haar_rd.rsp_row_ok;
  assign \haar_rd.rsp_data = haar_rd.rsp_data;

  bs_msr_scale #(
      .S0       (S0),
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
      .sii_any    (sii_any),
      .sii_newest (sii_newest),
      .sii_oldest (sii_oldest),
      .haar_any   (haar_any),
      .haar_newest(haar_newest),
      .haar_oldest(haar_oldest),
      .haar_age   (haar_age),
      .fbase_valid(fbase_valid),
      .fbase      (fbase),
      .closed     (closed),
      .last_seq   (last_seq),
      .sii_rd     (sii_rd),
      .haar_rd    (haar_rd)
  );

endmodule
