// One box filter of the detector, one lane, netlist against RTL. The filter size is 9
// by default, and BS_GATE_L<size> selects another.
`timescale 1ns / 1ps
module tb_det_filter_gate;
`ifdef BS_GATE_L51
  localparam int L = 51;
`elsif BS_GATE_L39
  localparam int L = 39;
`elsif BS_GATE_L27
  localparam int L = 27;
`elsif BS_GATE_L21
  localparam int L = 21;
`elsif BS_GATE_L15
  localparam int L = 15;
`else
  localparam int L = 9;
`endif
  localparam bit EVEN_ONLY = L >= 39;
  localparam int WIN_ROWS = 52;
  localparam int LB_W = 19;
  localparam int RESP_W = 32;
  localparam int STIM_W = 2 + WIN_ROWS * LB_W;
  localparam int RESULT_W = RESP_W + 1;
  localparam int CYCLES = 3000;
  localparam int WARM_UP = 150;
  localparam logic [RESULT_W-1:0] CONTROL = '0;
  localparam logic [RESULT_W-1:0] VALID = '0;
  localparam int NUM_FIELDS = 2;

  logic                           clk;
  logic                           rst_n;
  logic                           first;
  logic [WIN_ROWS-1:0][LB_W-1:0]  rows;
  logic [RESP_W-1:0]              resp;
  logic                           lap;

  bs_det_filter
`ifdef BS_GATE_RTL
  #(
      .L        (L),
      .LANES    (1),
      .EVEN_ONLY(EVEN_ONLY)
  )
`endif
  dut (
      .clk  (clk),
      .first(first),
      .rows (rows),
      .resp (resp),
      .lap  (lap)
  );

`define BS_GATE_BENCH "tb_det_filter_gate"
`define BS_GATE_INPUTS {rst_n, first, rows}
`define BS_GATE_OUTPUTS {resp, lap}

  function automatic string field_name(input int field);
    return field == 0 ? "resp" : "lap";
  endfunction

  function automatic int field_width(input int field);
    return field == 0 ? RESP_W : 1;
  endfunction

`include "bs_gate_vec.svh"

`ifdef BS_GATE_RTL
  initial begin
    if (WIN_ROWS != bs_det_pkg::WIN_ROWS || LB_W != bs_pkg::LB_W
        || RESP_W != bs_pkg::RESP_W) begin
      $fatal(1, "widths differ from bs_pkg and bs_det_pkg");
    end
  end

  // Integral image of a window of pixel rows, one column a beat. Each row of the window
  // has its own pattern: random, flat black or white, or a bright blob, so that both
  // signs of every lobe and the largest box sums appear.
  logic [LB_W-1:0] integral [WIN_ROWS];
  int              column = 0;
  int              row_width = 0;
  int              pattern = 0;
  int              gap = 0;

  function automatic int pixel(input int r, input int x);
    case (pattern)
      0: return 255;
      1: return 0;
      2: return ((r - 26) * (r - 26) + (x - 20) * (x - 20) < 40) ? 255 : 10;
      3: return (x / 4 + r / 4) % 2 == 0 ? 255 : 0;
      default: return int'(random64() % 256);
    endcase
  endfunction

  task automatic drive(input int cycle);
    int column_sum;
    rst_n = cycle >= 10;
    first = 1'b0;
    if (gap > 0) begin
      gap--;
      return;
    end
    if (column == row_width) begin
      column = 0;
      row_width = 20 + int'(random64() % 40);
      pattern = int'(random64() % 8);
      gap = chance(50) ? 0 : int'(random64() % 6);
      for (int r = 0; r < WIN_ROWS; r++) integral[r] = LB_W'(random64() % 4096);
      if (gap > 0) return;
    end
    first = column == 0;
    column_sum = 0;
    for (int r = 0; r < WIN_ROWS; r++) begin
      column_sum += pixel(r, column);
      integral[r] = integral[r] + LB_W'(column_sum);
      rows[r] = integral[r];
    end
    column++;
  endtask

  // No reset and no valid: the strips are known once the window has been filled
  function automatic logic [RESULT_W-1:0] care();
    return vec_cycle >= WARM_UP ? '1 : '0;
  endfunction
`endif

endmodule
