// Beat issue and window read of the detector, layout build (2 streams, 1 lane), netlist
// against RTL
`timescale 1ns / 1ps
module tb_det_read_gate;
  localparam int NUM_STREAMS = 2;
  localparam int SID_W = 1;
  localparam int POS_W = 12;
  localparam int LB_SLOT_W = 6;
  localparam int LB_SLOTS = 57;
  localparam int LB_W = 19;
  localparam int WIN_ROWS = 52;
  localparam int TOK_W = 3 + 2 + 2 + 16 + POS_W;
  localparam int BEAT_W = 2 + 2 + POS_W + POS_W + 1 + 4 + LB_SLOT_W + 2 * POS_W + TOK_W;
  localparam int DATA_W = NUM_STREAMS * LB_SLOTS * 2 * LB_W;
  localparam int STIM_W = 3 + SID_W + 3 * POS_W + LB_SLOT_W + TOK_W + DATA_W;
  localparam int RESULT_W = 1 + NUM_STREAMS + POS_W - 1 + BEAT_W + WIN_ROWS * LB_W;
  localparam int CYCLES = 4000;
  localparam logic [RESULT_W-1:0] CONTROL = {{(1 + NUM_STREAMS) {1'b1}}, {(POS_W - 1) {1'b0}},
                                             2'b11, {(BEAT_W - 2 + WIN_ROWS * LB_W) {1'b0}}};
  localparam logic [RESULT_W-1:0] VALID = {1'b0, {NUM_STREAMS{1'b1}}, {(POS_W - 1) {1'b0}},
                                           2'b11, {(BEAT_W - 2 + WIN_ROWS * LB_W) {1'b0}}};
  localparam int NUM_FIELDS = 5;

  logic                          clk;
  logic                          rst_n;
  logic                          launch;
  logic                          launch_tok;
  logic [SID_W-1:0]              launch_stream;
  logic [POS_W-1:0]              launch_y;
  logic [LB_SLOT_W-1:0]          launch_slot;
  logic [POS_W-1:0]              launch_width;
  logic [POS_W-1:0]              launch_rows;
  logic [TOK_W-1:0]              launch_token;
  logic                          issue_free;
  logic [NUM_STREAMS-1:0]        rd_en;
  logic [POS_W-2:0]              rd_word;
  logic [DATA_W-1:0]             rd_data;
  logic [BEAT_W-1:0]             beat_out;
  logic [WIN_ROWS*LB_W-1:0]      rows_out;

  bs_det_read
`ifdef BS_GATE_RTL
  #(
      .NUM_STREAMS(NUM_STREAMS),
      .DET_LANES  (1)
  )
`endif
  dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .launch       (launch),
      .launch_tok   (launch_tok),
      .launch_stream(launch_stream),
      .launch_y     (launch_y),
      .launch_slot  (launch_slot),
      .launch_width (launch_width),
      .launch_rows  (launch_rows),
      .launch_token (launch_token),
      .issue_free   (issue_free),
      .rd_en        (rd_en),
      .rd_word      (rd_word),
      .rd_data      (rd_data),
      .beat_out     (beat_out),
      .rows_out     (rows_out)
  );

`define BS_GATE_BENCH "tb_det_read_gate"
`define BS_GATE_INPUTS {rst_n, launch, launch_tok, launch_stream, launch_y, launch_slot, \
    launch_width, launch_rows, launch_token, rd_data}
`define BS_GATE_OUTPUTS {issue_free, rd_en, rd_word, beat_out, rows_out}

  function automatic string field_name(input int field);
    case (field)
      0: return "issue_free";
      1: return "rd_en";
      2: return "rd_word";
      3: return "beat_out";
      default: return "rows_out";
    endcase
  endfunction

  function automatic int field_width(input int field);
    case (field)
      0: return 1;
      1: return NUM_STREAMS;
      2: return POS_W - 1;
      3: return BEAT_W;
      default: return WIN_ROWS * LB_W;
    endcase
  endfunction

`include "bs_gate_vec.svh"

`ifdef BS_GATE_RTL
  initial begin
    if (BEAT_W != $bits(bs_det_pkg::bs_det_beat_t) || TOK_W != $bits(bs_pkg::bs_tok_t)
        || LB_SLOTS != bs_det_pkg::LB_SLOTS || WIN_ROWS != bs_det_pkg::WIN_ROWS
        || LB_W != bs_pkg::LB_W) begin
      $fatal(1, "widths differ from bs_pkg and bs_det_pkg");
    end
  end

  // Launches as the scheduler makes them, a cycle after the issue was free and never in
  // two cycles running: rows and tokens, back to back or after a gap, near the top of the
  // frame, at odd and even widths. The line buffer words are random in every cycle.
  logic issue_free_seen = 1'b0;

  task automatic drive(input int cycle);
    logic free;
    free = issue_free_seen;
    issue_free_seen = issue_free;
    rst_n = !(cycle < 10 || (cycle >= 2000 && cycle < 2003));
    rd_data = {random_wide(), random_wide()};
    if (!rst_n || launch || !free || chance(30)) begin
      launch = 1'b0;
      return;
    end
    launch = 1'b1;
    launch_tok = chance(20);
    launch_stream = SID_W'(random64());
    launch_y = chance(40) ? POS_W'(random64() % 30) : POS_W'(random64() % 400);
    launch_slot = LB_SLOT_W'(random64() % LB_SLOTS);
    launch_width = chance(10) ? POS_W'(320) : POS_W'(1 + random64() % 48);
    launch_rows = POS_W'(random64() % 400);
    launch_token = TOK_W'(random64());
  endtask

  // The read word matters with a read, the window rows with a beat
  function automatic logic [RESULT_W-1:0] care();
    logic [RESULT_W-1:0] mask;
    mask = {{(1 + NUM_STREAMS) {1'b1}}, {(POS_W - 1) {|rd_en}}, {BEAT_W{1'b1}},
            {(WIN_ROWS * LB_W) {beat_out[BEAT_W-1]}}};
    return mask;
  endfunction
`endif

endmodule
