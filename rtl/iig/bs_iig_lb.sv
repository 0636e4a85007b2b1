// Line buffer of one stream. Every RAM word holds one column of three slots, so 19 slot
// groups times two column parities give 38 masked two-port RAMs that the detector reads
// at one word address. Each pixel is written alone through the bit mask, from registered
// and replicated copies of its value and address, and the row's progress and tokens move
// one cycle after the write they follow.
module bs_iig_lb
  import bs_pkg::*;
#(
    parameter  int MAX_WIDTH = 1280,
    localparam int LB_SLOT_W = 6
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            px_valid,
    input logic        [        POS_W-1:0] px_x,
    input logic                            px_eol,
    input logic        [    LB_SLOT_W-1:0] px_slot,
    input logic        [     ROWSEQ_W-1:0] px_seq,
    input logic        [         LB_W-1:0] px_value,
    input logic                            tok_valid,
    input bs_tok_t                         tok,
    input logic        [     ROWSEQ_W-1:0] tok_seq,
    input logic        [    LB_SLOT_W-1:0] tok_slot,
    input logic        [        POS_W-1:0] tok_width,
    input logic        [        POS_W-1:0] tok_height,
    input logic        [     ROWSEQ_W-1:0] line_seq,
    input logic        [LINE_PERIOD_W-1:0] period,
          bs_lb_if.iig                     lb
);

  localparam int LB_SLOTS = 57;
  localparam int DEPTH = MAX_WIDTH / 2;
  localparam int RAM_ADDR_W = $clog2(DEPTH);
  localparam int GROUP_SLOTS = 3;
  localparam int GROUPS = LB_SLOTS / GROUP_SLOTS;
  localparam int BANKS = 2 * GROUPS;
  localparam int BANK_W = GROUP_SLOTS * LB_W;

  // Banks served by one copy of the write and read registers
  localparam int COPY_GROUPS = 5;
  localparam int COPIES = (GROUPS + COPY_GROUPS - 1) / COPY_GROUPS;

  // Slot decode
  logic [LB_SLOTS-1:0] slot_hot;

  always_comb begin
    for (int s = 0; s < LB_SLOTS; s++) begin
      slot_hot[s] = (px_slot == LB_SLOT_W'(s));
    end
  end

  // Write registers. The odd column of a line that ends on an even column is cleared.
  logic [COPIES-1:0][1:0][LB_W-1:0] wr_data_q;
  logic [COPIES-1:0][RAM_ADDR_W-1:0] wr_addr_q;
  logic [BANKS-1:0] wr_en_q;
  logic [BANKS-1:0][GROUP_SLOTS-1:0][1:0] wr_lane_q;

  for (genvar c = 0; c < COPIES; c++) begin : g_wr_copy
    (* keep *)
    always_ff @(posedge clk) begin
      wr_data_q[c][0] <= px_value;
      wr_data_q[c][1] <= px_x[0] ? px_value : '0;
      wr_addr_q[c] <= RAM_ADDR_W'(px_x[POS_W-1:1]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_en_q <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        wr_en_q[2*g] <= px_valid && !px_x[0] && (|slot_hot[GROUP_SLOTS*g+:GROUP_SLOTS]);
        wr_en_q[2*g+1] <= px_valid && (px_x[0] || px_eol)
            && (|slot_hot[GROUP_SLOTS*g+:GROUP_SLOTS]);
      end
    end
  end

  // Lane select of the mask, one copy per bank and half lane
  for (genvar b = 0; b < BANKS; b++) begin : g_lane_copy
    for (genvar lane = 0; lane < GROUP_SLOTS; lane++) begin : g_lane
      for (genvar half = 0; half < 2; half++) begin : g_half
        (* keep *)
        always_ff @(posedge clk) begin
          wr_lane_q[b][lane][half] <= slot_hot[GROUP_SLOTS*(b/2)+lane];
        end
      end
    end
  end

  // Read registers, on the word bits that address MAX_WIDTH / 2 words
  /* verilator lint_off UNUSEDSIGNAL */
  logic [POS_W-2:0] rd_word_full;
  assign rd_word_full = lb.rd_word;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [COPIES-1:0] rd_en_q;
  logic [COPIES-1:0][RAM_ADDR_W-1:0] rd_addr_q;

  for (genvar c = 0; c < COPIES; c++) begin : g_rd_copy
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rd_en_q[c] <= 1'b0;
      end else begin
        rd_en_q[c] <= lb.rd_en;
      end
      rd_addr_q[c] <= RAM_ADDR_W'(rd_word_full);
    end
  end

  // Bank RAMs
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    localparam int GROUP = b / 2;
    localparam int PARITY = b % 2;
    localparam int COPY = GROUP / COPY_GROUPS;

    logic [BANK_W-1:0] mask;
    logic [BANK_W-1:0] rdata;

    for (genvar lane = 0; lane < GROUP_SLOTS; lane++) begin : g_lane
      assign mask[lane*LB_W+:LB_W] = {
        {(LB_W - LB_W / 2) {wr_lane_q[b][lane][1]}}, {(LB_W / 2) {wr_lane_q[b][lane][0]}}
      };
      assign lb.rd_data[GROUP_SLOTS*GROUP+lane][PARITY] = rdata[lane*LB_W+:LB_W];
    end

    bs_ram_1r1w_mask #(
        .DEPTH (DEPTH),
        .WIDTH (BANK_W),
        .RD_LAT(2)
    ) u_bank (
        .clk    (clk),
        .wr_en  (wr_en_q[b]),
        .wr_addr(wr_addr_q[COPY]),
        .wr_mask(mask),
        .wr_data({GROUP_SLOTS{wr_data_q[COPY][PARITY]}}),
        .rd_en  (rd_en_q[COPY]),
        .rd_addr(rd_addr_q[COPY]),
        .rd_data(rdata)
    );
  end

  // Progress and tokens, one cycle after the write they follow
  logic                          eol_q;
  logic         [ROWSEQ_W-1:0]   seq_q;
  logic                          tok_valid_q;
  bs_tok_t                       tok_q;
  logic         [ROWSEQ_W-1:0]   tok_seq_q;
  logic         [LB_SLOT_W-1:0]  tok_slot_q;
  logic         [POS_W-1:0]      tok_width_q;
  logic         [POS_W-1:0]      tok_height_q;
  logic         [ROWSEQ_W-1:0]   line_seq_q;
  logic         [LINE_PERIOD_W-1:0] period_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eol_q <= 1'b0;
      seq_q <= '0;
      tok_valid_q <= 1'b0;
      tok_q <= '0;
      tok_seq_q <= '0;
      tok_slot_q <= '0;
      tok_width_q <= '0;
      tok_height_q <= '0;
      line_seq_q <= '1;
      period_q <= '0;
    end else begin
      eol_q <= px_valid && px_eol;
      seq_q <= px_seq;
      tok_valid_q <= tok_valid;
      tok_q <= tok;
      tok_seq_q <= tok_seq;
      tok_slot_q <= tok_slot;
      tok_width_q <= tok_width;
      tok_height_q <= tok_height;
      line_seq_q <= line_seq;
      period_q <= period;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lb.done_seq <= '0;
      lb.line_seq <= '1;
      lb.period <= '0;
      lb.tok_valid <= 1'b0;
      lb.tok <= '0;
      lb.tok_seq <= '0;
      lb.tok_slot <= '0;
      lb.tok_width <= '0;
      lb.tok_height <= '0;
    end else begin
      if (eol_q) begin
        lb.done_seq <= seq_q + 1'b1;
      end
      lb.line_seq <= line_seq_q;
      lb.period <= period_q;
      lb.tok_valid <= tok_valid_q;
      lb.tok <= tok_q;
      lb.tok_seq <= tok_seq_q;
      lb.tok_slot <= tok_slot_q;
      lb.tok_width <= tok_width_q;
      lb.tok_height <= tok_height_q;
    end
  end

endmodule
