// Line buffer of one stream: one single-port RAM per row slot, two columns a word. The
// detector reads every slot at one word address, and a slot being written skips its read.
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

  // Word assembly
  logic [      LB_W-1:0] even_value;
  logic                  wr_en;
  logic [RAM_ADDR_W-1:0] wr_addr;
  logic [ LB_SLOT_W-1:0] wr_slot;
  logic [    2*LB_W-1:0] wr_data;

  always_ff @(posedge clk) begin
    if (px_valid && !px_x[0]) begin
      even_value <= px_value;
    end
  end

  always_comb begin
    wr_en   = px_valid && (px_x[0] || px_eol);
    wr_addr = RAM_ADDR_W'(px_x[POS_W-1:1]);
    wr_slot = px_slot;
    wr_data = px_x[0] ? {px_value, even_value} : {{LB_W{1'b0}}, px_value};
  end

  // Only the word bits that address MAX_WIDTH / 2 words are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [POS_W-2:0] rd_word_full;
  assign rd_word_full = lb.rd_word;
  /* verilator lint_on UNUSEDSIGNAL */

  // Row RAMs
  for (genvar s = 0; s < LB_SLOTS; s++) begin : g_slot
    logic              write_here;
    logic [2*LB_W-1:0] rdata;

    assign write_here = wr_en && (wr_slot == LB_SLOT_W'(s));

    bs_ram_1rw #(
        .DEPTH (DEPTH),
        .WIDTH (2 * LB_W),
        .RD_LAT(2)
    ) u_row (
        .clk  (clk),
        .en   (write_here || lb.rd_en),
        .we   (write_here),
        .addr (write_here ? wr_addr : RAM_ADDR_W'(rd_word_full)),
        .wdata(wr_data),
        .rdata(rdata)
    );

    assign lb.rd_data[s][0] = rdata[LB_W-1:0];
    assign lb.rd_data[s][1] = rdata[2*LB_W-1:LB_W];
  end

  // Progress and tokens, one cycle after the write they follow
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
      if (px_valid && px_eol) begin
        lb.done_seq <= px_seq + 1'b1;
      end
      lb.line_seq <= line_seq;
      lb.period <= period;
      lb.tok_valid <= tok_valid;
      lb.tok <= tok;
      lb.tok_seq <= tok_seq;
      lb.tok_slot <= tok_slot;
      lb.tok_width <= tok_width;
      lb.tok_height <= tok_height;
    end
  end

endmodule
