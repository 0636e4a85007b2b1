// Store of one scale at 320-pixel rows, netlist against RTL. The scale is s0 = 2 by
// default, and BS_GATE_S<s0> selects another.
`timescale 1ns / 1ps
module tb_msr_scale_gate;
`ifdef BS_GATE_S5
  localparam int S0 = 5;
`elsif BS_GATE_S4
  localparam int S0 = 4;
`elsif BS_GATE_S3
  localparam int S0 = 3;
`else
  localparam int S0 = 2;
`endif
  localparam int MAX_WIDTH = 320;
  localparam int POS_W = 12;
  localparam int SII_W = 28;
  localparam int FTAG_W = 2;
  localparam int ROWSEQ_W = 16;
  localparam int AGE_W = 19;
  localparam int ROW_W = 12;
  localparam int DATA_W = 28;
  localparam int PORT_IN_W = 1 + FTAG_W + 2 * ROW_W;
  localparam int PORT_OUT_W = 3 + 4 * DATA_W;
  localparam int STIM_W = 4 + 2 * POS_W + SII_W + FTAG_W + 2 * POS_W + 2 * PORT_IN_W;
  localparam int WATERMARK_W = 2 + 4 * ROWSEQ_W + AGE_W + 8 + 8 * ROWSEQ_W;
  localparam int RESULT_W = WATERMARK_W + 2 * PORT_OUT_W;
  localparam int CYCLES = 9000;
  localparam logic [WATERMARK_W-1:0] WATERMARK_CONTROL = {
    1'b1, {(2 * ROWSEQ_W) {1'b0}}, 1'b1, {(2 * ROWSEQ_W + AGE_W) {1'b0}}, 4'hF,
    {(4 * ROWSEQ_W) {1'b0}}, 4'hF, {(4 * ROWSEQ_W) {1'b0}}
  };
  localparam logic [PORT_OUT_W-1:0] PORT_CONTROL = {3'b100, {(4 * DATA_W) {1'b0}}};
  localparam logic [PORT_OUT_W-1:0] PORT_VALID = {3'b100, {(4 * DATA_W) {1'b0}}};
  localparam logic [RESULT_W-1:0] CONTROL = {WATERMARK_CONTROL, PORT_CONTROL, PORT_CONTROL};
  localparam logic [RESULT_W-1:0] VALID = {{WATERMARK_W{1'b0}}, PORT_VALID, PORT_VALID};
  localparam int NUM_FIELDS = 19;

  logic                    clk;
  logic                    rst_n;
  logic                    in_valid;
  logic [POS_W-1:0]        in_x;
  logic [POS_W-1:0]        in_y;
  logic [SII_W-1:0]        in_value;
  logic                    in_sof;
  logic                    in_eof;
  logic [FTAG_W-1:0]       in_frame;
  logic [POS_W-1:0]        width;
  logic [POS_W-1:0]        height;
  logic                    sii_any;
  logic [ROWSEQ_W-1:0]     sii_newest;
  logic [ROWSEQ_W-1:0]     sii_oldest;
  logic                    haar_any;
  logic [ROWSEQ_W-1:0]     haar_newest;
  logic [ROWSEQ_W-1:0]     haar_oldest;
  logic [AGE_W-1:0]        haar_age;
  logic [3:0]              fbase_valid;
  logic [4*ROWSEQ_W-1:0]   fbase;
  logic [3:0]              closed;
  logic [4*ROWSEQ_W-1:0]   last_seq;
  logic                    sii_req_valid;
  logic [FTAG_W-1:0]       sii_req_frame;
  logic [ROW_W-1:0]        sii_req_row;
  logic [ROW_W-1:0]        sii_req_col;
  logic                    sii_rsp_valid;
  logic [1:0]              sii_rsp_row_ok;
  logic [4*DATA_W-1:0]     sii_rsp_data;
  logic                    haar_req_valid;
  logic [FTAG_W-1:0]       haar_req_frame;
  logic [ROW_W-1:0]        haar_req_row;
  logic [ROW_W-1:0]        haar_req_col;
  logic                    haar_rsp_valid;
  logic [1:0]              haar_rsp_row_ok;
  logic [4*DATA_W-1:0]     haar_rsp_data;

`ifdef BS_GATE_RTL
  bs_msr_scale_flat #(
      .S0       (S0),
      .MAX_WIDTH(MAX_WIDTH)
  ) dut (
`else
  bs_msr_scale dut (
`endif
      .clk                  (clk),
      .rst_n                (rst_n),
      .in_valid             (in_valid),
      .in_x                 (in_x),
      .in_y                 (in_y),
      .in_value             (in_value),
      .in_sof               (in_sof),
      .in_eof               (in_eof),
      .in_frame             (in_frame),
      .width                (width),
      .height               (height),
      .sii_any              (sii_any),
      .sii_newest           (sii_newest),
      .sii_oldest           (sii_oldest),
      .haar_any             (haar_any),
      .haar_newest          (haar_newest),
      .haar_oldest          (haar_oldest),
      .haar_age             (haar_age),
      .fbase_valid          (fbase_valid),
      .fbase                (fbase),
      .closed               (closed),
      .last_seq             (last_seq),
      .\sii_rd.req_valid    (sii_req_valid),
      .\sii_rd.req_frame    (sii_req_frame),
      .\sii_rd.req_row      (sii_req_row),
      .\sii_rd.req_col      (sii_req_col),
      .\sii_rd.rsp_valid    (sii_rsp_valid),
      .\sii_rd.rsp_row_ok   (sii_rsp_row_ok),
      .\sii_rd.rsp_data     (sii_rsp_data),
      .\haar_rd.req_valid   (haar_req_valid),
      .\haar_rd.req_frame   (haar_req_frame),
      .\haar_rd.req_row     (haar_req_row),
      .\haar_rd.req_col     (haar_req_col),
      .\haar_rd.rsp_valid   (haar_rsp_valid),
      .\haar_rd.rsp_row_ok  (haar_rsp_row_ok),
      .\haar_rd.rsp_data    (haar_rsp_data)
  );

`define BS_GATE_BENCH "tb_msr_scale_gate"
`define BS_GATE_INPUTS {rst_n, in_valid, in_sof, in_eof, in_x, in_y, in_value, in_frame, \
    width, height, sii_req_valid, sii_req_frame, sii_req_row, sii_req_col, haar_req_valid, \
    haar_req_frame, haar_req_row, haar_req_col}
`define BS_GATE_OUTPUTS {sii_any, sii_newest, sii_oldest, haar_any, haar_newest, \
    haar_oldest, haar_age, fbase_valid, fbase, closed, last_seq, sii_rsp_valid, \
    sii_rsp_row_ok, sii_rsp_data, haar_rsp_valid, haar_rsp_row_ok, haar_rsp_data}

  function automatic string field_name(input int field);
    case (field)
      0: return "sii_any";
      1: return "sii_newest";
      2: return "sii_oldest";
      3: return "haar_any";
      4: return "haar_newest";
      5: return "haar_oldest";
      6: return "haar_age";
      7: return "fbase_valid";
      8: return "fbase";
      9: return "closed";
      10: return "last_seq";
      11: return "sii_rd.rsp_valid";
      12: return "sii_rd.rsp_row_ok";
      13: return "sii_rd.rsp_data";
      14: return "haar_rd.rsp_valid";
      15: return "haar_rd.rsp_row_ok";
      default: return "haar_rd.rsp_data";
    endcase
  endfunction

  function automatic int field_width(input int field);
    case (field)
      0, 3, 11, 14: return 1;
      1, 2, 4, 5: return ROWSEQ_W;
      6: return AGE_W;
      7, 9: return 4;
      8, 10: return 4 * ROWSEQ_W;
      12, 15: return 2;
      default: return 4 * DATA_W;
    endcase
  endfunction

`include "bs_gate_vec.svh"

`ifdef BS_GATE_RTL
  initial begin
    if (POS_W != bs_pkg::POS_W || SII_W != bs_pkg::SII_W || AGE_W != bs_msr_pkg::MSR_AGE_W
        || ROW_W != bs_pkg::SCOORD_W - bs_pkg::FRAC_W) begin
      $fatal(1, "widths differ from bs_pkg and bs_msr_pkg");
    end
  end

  // Integral stream: frames of 40 to 100 x 30 to 50 pixels, lines with gaps, the start
  // token with pixel (0, 0) and the end token with the last pixel, or alone after a frame
  // that is cut short. Both read ports ask for rows and columns around the rows written
  // so far, of the current frame or an earlier one.
  int x = 0;
  int y = 0;
  int line_gap = 0;
  int frame_gap = 20;
  int frame_number = 0;
  int cut_row = -1;
  bit frame_open = 1'b0;

  task automatic read_request(output logic valid, output logic [FTAG_W-1:0] frame,
                              output logic [ROW_W-1:0] row, output logic [ROW_W-1:0] col);
    valid = chance(50);
    frame = chance(80) ? in_frame : FTAG_W'(random64());
    row = ROW_W'(int'(random64() % ((y + 8) / S0 + 4)) - 3);
    col = ROW_W'(int'(random64() % (int'(width) / S0 + 6)) - 3);
  endtask

  task automatic drive(input int cycle);
    rst_n = !(cycle < 10 || (cycle >= 5200 && cycle < 5203));
    in_valid = 1'b0;
    in_sof = 1'b0;
    in_eof = 1'b0;
    in_value = SII_W'(random64());
    read_request(sii_req_valid, sii_req_frame, sii_req_row, sii_req_col);
    read_request(haar_req_valid, haar_req_frame, haar_req_row, haar_req_col);
    if (!rst_n) begin
      frame_open = 1'b0;
      frame_gap = 30;
      sii_req_valid = 1'b0;
      haar_req_valid = 1'b0;
      return;
    end
    if (!frame_open) begin
      if (frame_gap > 0) begin
        frame_gap--;
        return;
      end
      frame_open = 1'b1;
      x = 0;
      y = 0;
      width = POS_W'(40 + random64() % 61);
      height = POS_W'(30 + random64() % 21);
      cut_row = chance(30) ? 12 + int'(random64() % 10) : -1;
      in_frame = FTAG_W'(frame_number);
      frame_number++;
      in_sof = 1'b1;
    end
    if (line_gap > 0) begin
      line_gap--;
      return;
    end
    if (y == cut_row) begin
      in_eof = 1'b1;
      frame_open = 1'b0;
      frame_gap = 5 + int'(random64() % 40);
      return;
    end
    in_valid = 1'b1;
    in_x = POS_W'(x);
    in_y = POS_W'(y);
    x++;
    if (x == int'(width)) begin
      x = 0;
      y++;
      line_gap = chance(20) ? 0 : 4 + int'(random64() % 20);
      if (y == int'(height)) begin
        in_eof = 1'b1;
        frame_open = 1'b0;
        frame_gap = 5 + int'(random64() % 40);
      end
    end
  endtask

  // A read's data matters for the rows that it finds live
  function automatic logic [PORT_OUT_W-1:0] port_care(input logic valid,
                                                      input logic [1:0] row_ok);
    logic [PORT_OUT_W-1:0] mask;
    mask = PORT_CONTROL;
    if (valid) begin
      mask[4*DATA_W+:2] = '1;
      for (int r = 0; r < 2; r++) begin
        if (row_ok[r]) mask[r*2*DATA_W+:2*DATA_W] = '1;
      end
    end
    return mask;
  endfunction

  // Row numbers matter while the ring holds rows, a frame's base and last row while
  // they are valid
  function automatic logic [WATERMARK_W-1:0] watermark_care();
    logic [4*ROWSEQ_W-1:0] base_mask;
    logic [4*ROWSEQ_W-1:0] last_mask;
    for (int f = 0; f < 4; f++) begin
      base_mask[f*ROWSEQ_W+:ROWSEQ_W] = {ROWSEQ_W{fbase_valid[f]}};
      last_mask[f*ROWSEQ_W+:ROWSEQ_W] = {ROWSEQ_W{closed[f]}};
    end
    return {1'b1, {(2 * ROWSEQ_W) {sii_any}}, 1'b1, {(2 * ROWSEQ_W + AGE_W) {haar_any}}, 4'hF,
            base_mask, 4'hF, last_mask};
  endfunction

  function automatic logic [RESULT_W-1:0] care();
    return {watermark_care(), port_care(sii_rsp_valid, sii_rsp_row_ok),
            port_care(haar_rsp_valid, haar_rsp_row_ok)};
  endfunction
`endif

endmodule
