// Read port of one ring: border rule, row tag check and the four parity banks.
// Stage 0 maps the two requested rows to stored rows and finds their distance from the
// newest started row. Stage 1 turns the distance into a slot. Stage 2 compares the slot's
// tag and enables only the banks of needed, live rows. The banks answer in stage 4, where
// the constants of the border rule are merged in. Rows past the last stored row of a frame
// that was cut short are reported lost, because the lines they need were never stored.
module bs_msr_rd
  import bs_pkg::*;
  import bs_msr_pkg::*;
#(
    parameter int ROWS = 42,
    parameter int COLS = 640,
    parameter int DATA_W = 28,
    parameter bit HAAR = 1'b0,
    localparam int RING_SLOT_W = $clog2(ROWS),
    localparam int HALF_COLS = (COLS + 1) / 2,
    localparam int DEPTH = (ROWS / 2) * HALF_COLS,
    localparam int BANK_ADDR_W = $clog2(DEPTH),
    localparam int NUM_FRAMES = 1 << FTAG_W
) (
    input logic clk,
    input logic rst_n,

    // Request
    input logic                        req_valid,
    input logic        [   FTAG_W-1:0] req_frame,
    input logic signed [MSR_IDX_W-1:0] req_row,
    input logic signed [MSR_IDX_W-1:0] req_col,

    // Ring state
    input logic [RING_SLOT_W-1:0]             top_slot,
    input logic [   ROWSEQ_W-1:0]             top_seq,
    input logic [       ROWS-1:0]             tag_valid,
    input logic [       ROWS-1:0][FTAG_W-1:0] tag_frame,

    // Frame table
    input logic [NUM_FRAMES-1:0]                frame_valid,
    input logic [NUM_FRAMES-1:0][ ROWSEQ_W-1:0] frame_base,
    input logic [NUM_FRAMES-1:0]                frame_closed,
    input logic [NUM_FRAMES-1:0][MSR_IDX_W-1:0] frame_cols,
    input logic [NUM_FRAMES-1:0]                frame_whole,
    input logic [NUM_FRAMES-1:0][MSR_IDX_W-1:0] frame_last,

    // Banks, index {slot parity, column parity}
    output logic [3:0]                  bank_rd_en,
    output logic [3:0][BANK_ADDR_W-1:0] bank_rd_addr,
    input  logic [3:0][     DATA_W-1:0] bank_rd_data,

    // Response
    output logic                        rsp_valid,
    output logic [1:0]                  rsp_row_ok,
    output logic [1:0][1:0][DATA_W-1:0] rsp_data
);

  localparam int SUM_W = MSR_IDX_W + 1;

  function automatic logic [BANK_ADDR_W-1:0] row_base(input logic [RING_SLOT_W-1:0] slot);
    return BANK_ADDR_W'(32'(slot >> 1) * HALF_COLS);
  endfunction

  // Stage 0: rows and columns of the block
  logic                                       frame_ok;
  logic                                       closed;
  logic                                       whole;
  logic                                       cut;
  logic signed [    SUM_W-1:0]                last;
  logic signed [    SUM_W-1:0]                cols;
  logic        [ ROWSEQ_W-1:0]                base;
  logic signed [    SUM_W-1:0]                row_in    [2];
  logic signed [    SUM_W-1:0]                col_in    [2];
  logic        [          1:0]                row_out;
  logic        [          1:0]                row_lost;
  logic signed [MSR_IDX_W-1:0]                row_phys  [2];
  logic        [          1:0]                col_const;
  logic        [          1:0][MSR_IDX_W-1:0] col_idx;
  logic        [          1:0][ ROWSEQ_W-1:0] row_dist;
  logic        [          1:0]                row_clamp;
  logic        [ ROWSEQ_W-1:0]                last_dist;
  logic                                       row_dup;
  logic                                       col_dup;

  always_comb begin
    frame_ok = frame_valid[req_frame];
    closed = frame_closed[req_frame];
    whole = closed && frame_whole[req_frame];
    cut = closed && !frame_whole[req_frame];
    last = SUM_W'($signed(frame_last[req_frame]));
    cols = SUM_W'($signed(frame_cols[req_frame]));
    base = frame_base[req_frame];
    last_dist = top_seq - base - ROWSEQ_W'(last);
    for (int i = 0; i < 2; i++) begin
      row_in[i] = SUM_W'(req_row) + SUM_W'(i);
      col_in[i] = SUM_W'(req_col) + SUM_W'(i);
      row_clamp[i] = !HAAR && whole && row_in[i] > last;
      row_lost[i] = cut && row_in[i] > last;
      if (HAAR) begin
        row_out[i]   = (row_in[i] < -1) || (whole && row_in[i] > last);
        row_phys[i]  = MSR_IDX_W'(row_in[i]);
        col_const[i] = (col_in[i] < -1) || (col_in[i] >= cols);
        col_idx[i]   = MSR_IDX_W'(col_in[i] + 1);
      end else begin
        row_out[i]   = (row_in[i] < 0) || (whole && last < 0);
        row_phys[i]  = row_clamp[i] ? MSR_IDX_W'(last) : MSR_IDX_W'(row_in[i]);
        col_const[i] = col_in[i] < 0;
        col_idx[i]   = (col_in[i] >= cols) ? MSR_IDX_W'(cols - 1) : MSR_IDX_W'(col_in[i]);
      end
      // Both distances are formed at once and the clamp only selects, which keeps the
      // subtraction off the compare
      row_dist[i] = row_clamp[i] ? last_dist : top_seq - base - ROWSEQ_W'(req_row) - ROWSEQ_W'(i);
    end
    row_dup = !HAAR && whole && SUM_W'(req_row) >= last;
    col_dup = !HAAR && SUM_W'(req_col) >= cols - 1;
  end

  logic                                         s1_valid;
  logic        [     FTAG_W-1:0]                s1_frame;
  /* verilator lint_off UNUSEDSIGNAL */
  // The stored rows of a request are compared with the row tags by the ring checker
  // only. The read itself relies on the row distance.
  logic signed [  MSR_IDX_W-1:0]                s1_row_phys  [2];
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         s1_frame_ok;
  logic        [            1:0]                s1_row_out;
  logic        [            1:0]                s1_row_lost;
  logic        [            1:0]                s1_col_const;
  logic        [            1:0][MSR_IDX_W-1:0] s1_col_idx;
  logic        [            1:0][ ROWSEQ_W-1:0] s1_row_dist;
  logic                                         s1_row_dup;
  logic                                         s1_col_dup;
  logic        [RING_SLOT_W-1:0]                s1_top_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= req_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_frame <= req_frame;
    s1_frame_ok <= frame_ok;
    s1_row_out <= row_out;
    s1_row_lost <= row_lost;
    s1_row_phys <= row_phys;
    s1_col_const <= col_const;
    s1_col_idx <= col_idx;
    s1_row_dist <= row_dist;
    s1_row_dup <= row_dup;
    s1_col_dup <= col_dup;
    s1_top_slot <= top_slot;
  end

  // Stage 1: slots
  logic signed [RING_SLOT_W:0]                  slot_diff[2];
  logic        [          1:0][RING_SLOT_W-1:0] slot;
  logic        [          1:0]                  dist_ok;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      slot_diff[i] = $signed({1'b0, s1_top_slot}) -
          $signed({1'b0, s1_row_dist[i][RING_SLOT_W-1:0]});
      slot[i] = (slot_diff[i] < 0) ? RING_SLOT_W'(slot_diff[i] + ROWS) : RING_SLOT_W'(slot_diff[i]);
      dist_ok[i] = s1_row_dist[i] < ROWSEQ_W'(ROWS);
    end
  end

  logic                                         s2_valid;
  logic        [     FTAG_W-1:0]                s2_frame;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [  MSR_IDX_W-1:0]                s2_row_phys  [2];
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         s2_frame_ok;
  logic        [            1:0]                s2_row_out;
  logic        [            1:0]                s2_row_lost;
  logic        [            1:0]                s2_col_const;
  logic        [            1:0][MSR_IDX_W-1:0] s2_col_idx;
  logic        [            1:0]                s2_dist_ok;
  logic        [            1:0][RING_SLOT_W-1:0] s2_slot;
  logic                                         s2_row_dup;
  logic                                         s2_col_dup;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_frame <= s1_frame;
    s2_row_phys <= s1_row_phys;
    s2_frame_ok <= s1_frame_ok;
    s2_row_out <= s1_row_out;
    s2_row_lost <= s1_row_lost;
    s2_col_const <= s1_col_const;
    s2_col_idx <= s1_col_idx;
    s2_dist_ok <= dist_ok;
    s2_slot <= slot;
    s2_row_dup <= s1_row_dup;
    s2_col_dup <= s1_col_dup;
  end

  // Stage 2: tag check, bank enables
  logic [1:0]           live;
  logic [1:0]           need;
  logic [1:0]           row_rd;
  logic [1:0]           col_rd;
  logic [1:0]           row_ok;
  logic [1:0][1:0]      value_zero;
  logic [1:0][1:0][1:0] value_bank;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      live[i] = !s2_row_lost[i] && s2_dist_ok[i] && tag_valid[s2_slot[i]]
          && (tag_frame[s2_slot[i]] == s2_frame);
      need[i] = !s2_row_out[i] && !(&s2_col_const);
      row_rd[i] = s2_frame_ok && need[i] && live[i] && !(i == 1 && s2_row_dup);
      col_rd[i] = !s2_col_const[i] && !(i == 1 && s2_col_dup);
      row_ok[i] = s2_frame_ok && (!need[i] || live[i]);
    end
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        value_zero[i][j] = !s2_frame_ok || s2_row_out[i] || s2_col_const[j] || !live[i];
        value_bank[i][j] = {s2_slot[i][0], s2_col_idx[j][0]};
      end
    end
  end

  // A block holds two consecutive stored rows and columns at most, so every bank is
  // wanted by one (row, column) pair at most.
  always_comb begin
    bank_rd_en   = '0;
    bank_rd_addr = '0;
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        if (s2_valid && row_rd[i] && col_rd[j]) begin
          bank_rd_en[value_bank[i][j]]   = 1'b1;
          bank_rd_addr[value_bank[i][j]] = row_base(s2_slot[i]) + BANK_ADDR_W'(s2_col_idx[j] >> 1);
        end
      end
    end
  end

  // Stages 3 and 4: bank access
  logic                 s3_valid;
  logic                 s4_valid;
  logic [1:0]           s3_row_ok;
  logic [1:0]           s4_row_ok;
  logic [1:0][1:0]      s3_zero;
  logic [1:0][1:0]      s4_zero;
  logic [1:0][1:0][1:0] s3_bank;
  logic [1:0][1:0][1:0] s4_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    s3_row_ok <= row_ok;
    s3_zero   <= value_zero;
    s3_bank   <= value_bank;
    s4_row_ok <= s3_row_ok;
    s4_zero   <= s3_zero;
    s4_bank   <= s3_bank;
  end

  assign rsp_valid  = s4_valid;
  assign rsp_row_ok = s4_row_ok;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        rsp_data[i][j] = s4_zero[i][j] ? '0 : bank_rd_data[s4_bank[i][j]];
      end
    end
  end

endmodule
