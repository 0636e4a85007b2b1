// Haar producer of one scale. While SII row v arrives it computes Haar row v-1 from rows
// v-2, v-1 (kept in its own buffer) and v, and on the frame's last line also row v as the
// flushed row, whose lower neighbour is the clamp row (row v again). After a cut the
// scale replays the last complete row from the buffer to produce its flushed row. Only
// the low 16 bits of the integrals are kept, because the responses fit in 16 bits signed.
module bs_msr_haar
  import bs_pkg::*;
  import bs_msr_pkg::*;
#(
    parameter int COLS = 640,
    parameter int RING_SLOT_W = 6,
    localparam int COL_W = $clog2(COLS + 2)
) (
    input logic clk,
    input logic rst_n,

    // Samples of a sampled line, in column order
    input logic                   smp_valid,
    input logic [      COL_W-1:0] smp_col,
    input logic [     HAAR_W-1:0] smp_value,
    input logic                   smp_last,
    input logic                   smp_flush,
    input logic                   smp_replay,
    input logic [            1:0] smp_lane,
    input logic [  MSR_IDX_W-1:0] smp_row,
    input logic [     FTAG_W-1:0] smp_frame,
    input logic [RING_SLOT_W-1:0] smp_slot,
    input logic [RING_SLOT_W-1:0] smp_flush_slot,

    // Haar ring writes: port 0 row v-1, port 1 the flushed row v
    output logic [1:0]                  wr_valid,
    output logic [1:0][RING_SLOT_W-1:0] wr_slot,
    output logic [1:0][      COL_W-1:0] wr_col,
    output logic [1:0][   2*HAAR_W-1:0] wr_data,

    // Row completions, the flushed row one cycle after row v-1
    output logic                 done,
    output logic [   FTAG_W-1:0] done_frame,
    output logic [MSR_IDX_W-1:0] done_row
);

  localparam int BUF_MACRO_DEPTH = 4096 / (3 * HAAR_W) + 1;
  localparam int BUF_DEPTH = (COLS > BUF_MACRO_DEPTH) ? COLS : BUF_MACRO_DEPTH;
  localparam int BUF_ADDR_W = $clog2(BUF_DEPTH);

  typedef logic signed [HAAR_W-1:0] haar_t;

  // Line info, held from the sample to the buffer data
  typedef struct packed {
    logic                   last;
    logic                   flush;
    logic                   replay;
    logic [COL_W-1:0]       col;
    logic [MSR_IDX_W-1:0]   row;
    logic [FTAG_W-1:0]      frame;
    logic [RING_SLOT_W-1:0] slot;
    logic [RING_SLOT_W-1:0] flush_slot;
  } step_t;

  // Buffer of the last three rows, row v in lane v mod 3. A line writes only its own lane,
  // so a line cut short leaves rows v-1 and v-2 whole for the replay.
  logic  [3*HAAR_W-1:0] buf_rd_data;
  logic                 buf_wr_en;
  logic  [3*HAAR_W-1:0] buf_wr_mask;
  logic  [3*HAAR_W-1:0] buf_wr_data;

  logic  [         1:0] q_valid;
  step_t                q_step      [2];
  logic  [  HAAR_W-1:0] q_value     [2];
  logic  [         1:0] q_lane      [2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_valid <= '0;
    end else begin
      q_valid <= {q_valid[0], smp_valid};
    end
  end

  always_ff @(posedge clk) begin
    q_step[0] <= '{
        last: smp_last,
        flush: smp_flush,
        replay: smp_replay,
        col: smp_col,
        row: smp_row,
        frame: smp_frame,
        slot: smp_slot,
        flush_slot: smp_flush_slot
    };
    q_step[1] <= q_step[0];
    q_value[0] <= smp_value;
    q_value[1] <= q_value[0];
    q_lane[0] <= smp_lane;
    q_lane[1] <= q_lane[0];
  end

  // The depth is padded so that the mask wrapper always builds the buffer from a macro,
  // because a read port on flops would be a full multiplexer.
  bs_ram_1r1w_mask #(
      .DEPTH (BUF_DEPTH),
      .WIDTH (3 * HAAR_W),
      .RD_LAT(2)
  ) u_buf (
      .clk    (clk),
      .wr_en  (buf_wr_en),
      .wr_addr(BUF_ADDR_W'(q_step[1].col)),
      .wr_mask(buf_wr_mask),
      .wr_data(buf_wr_data),
      .rd_en  (smp_valid),
      .rd_addr(BUF_ADDR_W'(smp_col)),
      .rd_data(buf_rd_data)
  );

  // Column terms. A replayed row takes its own lane as the current row.
  haar_t [2:0] lane_value;
  haar_t       own;
  haar_t       above;
  haar_t       above2;
  haar_t       value;

  assign lane_value = buf_rd_data;

  always_comb begin
    case (q_lane[1])
      2'd1: begin
        own = lane_value[1];
        above = lane_value[0];
        above2 = lane_value[2];
      end
      2'd2: begin
        own = lane_value[2];
        above = lane_value[1];
        above2 = lane_value[0];
      end
      default: begin
        own = lane_value[0];
        above = lane_value[2];
        above2 = lane_value[1];
      end
    endcase
    if ($signed(q_step[1].row) < 1) above = '0;
    if ($signed(q_step[1].row) < 2) above2 = '0;
    value = q_step[1].replay ? own : haar_t'(q_value[1]);
  end

  assign buf_wr_en   = q_valid[1] && !q_step[1].replay;
  assign buf_wr_data = {3{q_value[1]}};

  always_comb begin
    buf_wr_mask = '0;
    for (int l = 0; l < 3; l++) begin
      if (q_lane[1] == 2'(l)) buf_wr_mask[l*HAAR_W+:HAAR_W] = '1;
    end
  end

  logic  c_valid;
  logic  c_clamp;
  logic  c_first;
  step_t c_step;
  haar_t c_dx;
  haar_t c_hy;
  haar_t c_dx_flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
      c_clamp <= 1'b0;
    end else begin
      c_valid <= q_valid[1] || (c_valid && c_step.last && !c_clamp);
      c_clamp <= !q_valid[1] && c_valid && c_step.last && !c_clamp;
    end
  end

  // The clamp column repeats the terms of the last column.
  always_ff @(posedge clk) begin
    if (q_valid[1]) begin
      c_step <= q_step[1];
      c_first <= q_step[1].col == '0;
      c_dx <= value - above2;
      c_hy <= value - (above <<< 1) + above2;
      c_dx_flush <= value - above;
    end else if (c_valid && !c_clamp) begin
      c_step.col <= c_step.col + 1'b1;
      c_first <= 1'b0;
    end
  end

  // Window of the two previous columns
  haar_t w1_dx;
  haar_t w1_hy;
  haar_t w1_dx_flush;
  haar_t w2_dx;
  haar_t w2_hy;
  haar_t w2_dx_flush;
  haar_t p1_dx;
  haar_t p1_dx_flush;
  haar_t p2_dx;
  haar_t p2_hy;
  haar_t p2_dx_flush;

  assign p1_dx = c_first ? '0 : w1_dx;
  assign p1_dx_flush = c_first ? '0 : w1_dx_flush;
  assign p2_dx = c_first ? '0 : w2_dx;
  assign p2_hy = c_first ? '0 : w2_hy;
  assign p2_dx_flush = c_first ? '0 : w2_dx_flush;

  // The window is reset although the first column masks it. Synthesis folds that mask
  // into the carry logic of the response adders, where an unknown window from power-up
  // reaches the first column's response in gate-level simulation.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w1_dx <= '0;
      w1_hy <= '0;
      w1_dx_flush <= '0;
      w2_dx <= '0;
      w2_hy <= '0;
      w2_dx_flush <= '0;
    end else if (c_valid) begin
      w1_dx <= c_dx;
      w1_hy <= c_hy;
      w1_dx_flush <= c_dx_flush;
      w2_dx <= p1_dx;
      w2_hy <= c_first ? '0 : w1_hy;
      w2_dx_flush <= p1_dx_flush;
    end
  end

  // Responses
  logic                    h_valid;
  logic                    h_clamp;
  logic                    h_flush;
  logic                    h_replay;
  logic  [      COL_W-1:0] h_col;
  logic  [  MSR_IDX_W-1:0] h_row;
  logic  [     FTAG_W-1:0] h_frame;
  logic  [RING_SLOT_W-1:0] h_slot;
  logic  [RING_SLOT_W-1:0] h_flush_slot;
  haar_t                   h_x;
  haar_t                   h_y;
  haar_t                   h_x_flush;
  haar_t                   h_y_flush;
  logic                    flush_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      h_valid <= 1'b0;
      h_clamp <= 1'b0;
      flush_done <= 1'b0;
    end else begin
      h_valid <= c_valid;
      h_clamp <= c_valid && c_clamp;
      flush_done <= h_valid && h_clamp && h_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (c_valid) begin
      h_flush <= c_step.flush;
      h_replay <= c_step.replay;
      h_col <= c_step.col;
      h_row <= c_step.row;
      h_frame <= c_step.frame;
      h_slot <= c_step.slot;
      h_flush_slot <= c_step.flush_slot;
      h_x <= c_dx - (p1_dx <<< 1) + p2_dx;
      h_y <= c_hy - p2_hy;
      h_x_flush <= c_dx_flush - (p1_dx_flush <<< 1) + p2_dx_flush;
      h_y_flush <= p2_dx_flush - c_dx_flush;
    end
  end

  assign wr_valid = {h_valid && h_flush, h_valid && !h_replay};
  assign wr_slot  = {h_flush_slot, h_slot};
  assign wr_col   = {h_col, h_col};
  assign wr_data  = {{h_y_flush, h_x_flush}, {h_y, h_x}};

  // Row v-1 completes with its last write, the flushed row in the next cycle. A replay
  // completes only the flushed row.
  logic [MSR_IDX_W-1:0] flush_row;
  logic [FTAG_W-1:0]    flush_frame;

  always_ff @(posedge clk) begin
    flush_row   <= h_row;
    flush_frame <= h_frame;
  end

  assign done = (h_valid && h_clamp && !h_replay) || flush_done;
  assign done_frame = flush_done ? flush_frame : h_frame;
  assign done_row = flush_done ? flush_row : h_row - 1'b1;

endmodule
