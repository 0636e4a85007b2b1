// One ring of a scale: four parity banks, the slot tags and the row pointers.
// Row q lives in slot q mod ROWS. The slot counters move by one per started or completed
// row, so no modulo is needed. A start clears the slot's live flag, a live completion
// sets it and records the row's frame tag. The read port reaches a bank only for a row
// among the last ROWS started whose slot is live with the requested frame tag, and that
// slot can then only hold that row, so the row number itself need not be kept.
module bs_msr_ring
  import bs_pkg::*;
  import bs_msr_pkg::*;
#(
    parameter int ROWS = 42,
    parameter int COLS = 640,
    parameter int DATA_W = 28,
    parameter bit HAAR = 1'b0,
    parameter int TOP_INIT = 1,
    localparam int RING_SLOT_W = $clog2(ROWS),
    localparam int COL_W = $clog2(COLS + 1),
    localparam int NUM_FRAMES = 1 << FTAG_W
) (
    input logic clk,
    input logic rst_n,

    // Row events
    input  logic                   adv,
    input  logic                   done,
    input  logic                   done_live,
    input  logic [     FTAG_W-1:0] done_frame,
    /* verilator lint_off UNUSEDSIGNAL */
    // The row number of a completed row is kept by the ring checker only
    input  logic [  MSR_IDX_W-1:0] done_row,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [RING_SLOT_W-1:0] top_slot,
    output logic [   ROWSEQ_W-1:0] top_seq,
    output logic [   ROWSEQ_W-1:0] newest_seq,
    output logic [   ROWSEQ_W-1:0] oldest_seq,
    output logic                   any,

    // Writes, two ports at different slot parities
    input logic [1:0]                  wr_valid,
    input logic [1:0][RING_SLOT_W-1:0] wr_slot,
    input logic [1:0][      COL_W-1:0] wr_col,
    input logic [1:0][     DATA_W-1:0] wr_data,

    // Frame table
    input logic [NUM_FRAMES-1:0]                frame_valid,
    input logic [NUM_FRAMES-1:0][ ROWSEQ_W-1:0] frame_base,
    input logic [NUM_FRAMES-1:0]                frame_closed,
    input logic [NUM_FRAMES-1:0][MSR_IDX_W-1:0] frame_cols,
    input logic [NUM_FRAMES-1:0]                frame_whole,
    input logic [NUM_FRAMES-1:0][MSR_IDX_W-1:0] frame_last,

    bs_srd_if.store rd
);

  localparam int HALF_COLS = (COLS + 1) / 2;
  localparam int DEPTH = (ROWS / 2) * HALF_COLS;
  localparam int BANK_ADDR_W = $clog2(DEPTH);

  function automatic logic [RING_SLOT_W-1:0] slot_next(input logic [RING_SLOT_W-1:0] slot);
    return (slot == RING_SLOT_W'(ROWS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Pointers
  logic [RING_SLOT_W-1:0] newest_slot;
  logic [RING_SLOT_W-1:0] adv_slot;
  logic [RING_SLOT_W-1:0] done_slot;

  assign adv_slot  = slot_next(top_slot);
  assign done_slot = slot_next(newest_slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      top_slot <= '0;
      newest_slot <= '0;
      top_seq <= ROWSEQ_W'(TOP_INIT);
      newest_seq <= ROWSEQ_W'(TOP_INIT);
      oldest_seq <= ROWSEQ_W'(TOP_INIT + 1);
      any <= 1'b0;
    end else begin
      if (adv) begin
        top_slot <= adv_slot;
        top_seq  <= top_seq + 1'b1;
        if (top_seq - oldest_seq == ROWSEQ_W'(ROWS - 1)) begin
          oldest_seq <= oldest_seq + 1'b1;
        end
      end
      if (done) begin
        newest_slot <= done_slot;
        newest_seq <= newest_seq + 1'b1;
        any <= 1'b1;
      end
    end
  end

  // Tags
  logic [ROWS-1:0]             tag_valid;
  logic [ROWS-1:0][FTAG_W-1:0] tag_frame;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= '0;
    end else begin
      for (int k = 0; k < ROWS; k++) begin
        if (adv && adv_slot == RING_SLOT_W'(k)) begin
          tag_valid[k] <= 1'b0;
        end
        if (done && done_live && done_slot == RING_SLOT_W'(k)) begin
          tag_valid[k] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (done && done_live) begin
      tag_frame[done_slot] <= done_frame;
    end
  end

  // Banks
  logic [3:0]                  bank_wr_en;
  logic [3:0][BANK_ADDR_W-1:0] bank_wr_addr;
  logic [3:0][     DATA_W-1:0] bank_wr_data;
  logic [3:0]                  bank_rd_en;
  logic [3:0][BANK_ADDR_W-1:0] bank_rd_addr;
  logic [3:0][     DATA_W-1:0] bank_rd_data;

  always_comb begin
    bank_wr_en   = '0;
    bank_wr_addr = '0;
    bank_wr_data = '0;
    for (int p = 0; p < 2; p++) begin
      if (wr_valid[p]) begin
        bank_wr_en[{wr_slot[p][0], wr_col[p][0]}] = 1'b1;
        bank_wr_addr[{
          wr_slot[p][0], wr_col[p][0]
        }] = BANK_ADDR_W'(32'(wr_slot[p] >> 1) * HALF_COLS) + BANK_ADDR_W'(wr_col[p] >> 1);
        bank_wr_data[{wr_slot[p][0], wr_col[p][0]}] = wr_data[p];
      end
    end
  end

  for (genvar b = 0; b < 4; b++) begin : g_bank
    bs_ram_1r1w_pack #(
        .DEPTH (DEPTH),
        .WIDTH (DATA_W),
        .RD_LAT(2)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (bank_wr_en[b]),
        .wr_addr(bank_wr_addr[b]),
        .wr_data(bank_wr_data[b]),
        .rd_en  (bank_rd_en[b]),
        .rd_addr(bank_rd_addr[b]),
        .rd_data(bank_rd_data[b])
    );
  end

  // Read port
  bs_msr_rd #(
      .ROWS  (ROWS),
      .COLS  (COLS),
      .DATA_W(DATA_W),
      .HAAR  (HAAR)
  ) u_rd (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (rd.req_valid),
      .req_frame   (rd.req_frame),
      .req_row     (rd.req_row),
      .req_col     (rd.req_col),
      .top_slot    (top_slot),
      .top_seq     (top_seq),
      .tag_valid   (tag_valid),
      .tag_frame   (tag_frame),
      .frame_valid (frame_valid),
      .frame_base  (frame_base),
      .frame_closed(frame_closed),
      .frame_cols  (frame_cols),
      .frame_whole (frame_whole),
      .frame_last  (frame_last),
      .bank_rd_en  (bank_rd_en),
      .bank_rd_addr(bank_rd_addr),
      .bank_rd_data(bank_rd_data),
      .rsp_valid   (rd.rsp_valid),
      .rsp_row_ok  (rd.rsp_row_ok),
      .rsp_data    (rd.rsp_data)
  );

endmodule
