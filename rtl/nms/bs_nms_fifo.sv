// Queue of found maxima and tokens ahead of the sub-pixel solve. Two entries can arrive in
// one cycle, so the queue is two RAM banks by position parity. An end-of-frame token read
// out rewinds the reader past the two entries behind it and pauses it for at least
// EOF_GAP cycles and for as long as pause is high, which keeps the next candidates clear
// of the threshold update that the token triggers.
module bs_nms_fifo
  import bs_pkg::*;
  import bs_nms_pkg::*;
#(
    parameter int DEPTH = 1024,
    parameter int HOLD_FREE = 704,
    parameter int EOF_GAP = 12,
    localparam int PTR_W = $clog2(DEPTH)
) (
    input  logic        clk,
    input  logic        rst_n,
    input  bs_nms_ent_t ent1,
    input  logic        ent1_valid,
    input  bs_nms_ent_t ent2,
    input  logic        ent2_valid,
    input  logic        pause,
    output logic        hold,
    output bs_nms_ent_t head,
    output logic        head_valid
);

  localparam int BANK_DEPTH = DEPTH / 2;
  localparam int BANK_AW = PTR_W - 1;
  localparam int ENT_W = $bits(bs_nms_ent_t);
  localparam int GAP_W = $clog2(EOF_GAP + 1);

  logic        [    PTR_W:0]              wr_ptr;
  logic        [    PTR_W:0]              rd_ptr;
  logic        [    PTR_W:0]              issue_ptr;
  logic        [  GAP_W-1:0]              gap;

  // Writes
  logic                                   first_valid;
  logic                                   second_valid;
  bs_nms_ent_t                            first_ent;
  logic        [        1:0]              bank_we;
  logic        [        1:0][BANK_AW-1:0] bank_waddr;
  logic        [        1:0][  ENT_W-1:0] bank_wdata;
  logic        [BANK_AW-1:0]              wr_next_addr;

  assign first_valid = ent1_valid || ent2_valid;
  assign second_valid = ent1_valid && ent2_valid;
  assign first_ent = ent1_valid ? ent1 : ent2;
  assign wr_next_addr = wr_ptr[PTR_W-1:1] + BANK_AW'(wr_ptr[0]);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      if (wr_ptr[0] == 1'(b)) begin
        bank_we[b] = first_valid;
        bank_waddr[b] = wr_ptr[PTR_W-1:1];
        bank_wdata[b] = first_ent;
      end else begin
        bank_we[b] = second_valid;
        bank_waddr[b] = wr_next_addr;
        bank_wdata[b] = ent2;
      end
    end
  end

  // Reads
  logic                  issue;
  logic [1:0]            issue_pipe;
  logic [1:0][  PTR_W:0] ptr_pipe;
  logic [1:0]            bank_pipe;
  logic [1:0][ENT_W-1:0] bank_rdata;
  logic                  rewind;

  assign issue = (issue_ptr != wr_ptr) && (gap == '0) && !pause && !rewind;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    bs_ram_1r1w #(
        .DEPTH (BANK_DEPTH),
        .WIDTH (ENT_W),
        .RD_LAT(2)
    ) u_ram (
        .clk    (clk),
        .wr_en  (bank_we[b]),
        .wr_addr(bank_waddr[b]),
        .wr_data(bank_wdata[b]),
        .rd_en  (issue && (issue_ptr[0] == 1'(b))),
        .rd_addr(issue_ptr[PTR_W-1:1]),
        .rd_data(bank_rdata[b])
    );
  end

  assign head = bank_rdata[bank_pipe[1]];
  assign head_valid = issue_pipe[1];
  assign rewind = head_valid && head.is_tok && head.tok.eof;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      issue_ptr <= '0;
      issue_pipe <= '0;
      gap <= '0;
    end else begin
      wr_ptr <= wr_ptr + (PTR_W + 1)'(first_valid) + (PTR_W + 1)'(second_valid);
      issue_pipe <= {issue_pipe[0] && !rewind, issue};
      if (head_valid) begin
        rd_ptr <= ptr_pipe[1] + 1'b1;
      end
      if (rewind) begin
        issue_ptr <= ptr_pipe[1] + 1'b1;
        gap <= GAP_W'(EOF_GAP);
      end else begin
        if (issue) begin
          issue_ptr <= issue_ptr + 1'b1;
        end
        if (gap != '0) begin
          gap <= gap - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    ptr_pipe[0]  <= issue_ptr;
    ptr_pipe[1]  <= ptr_pipe[0];
    bank_pipe[0] <= issue_ptr[0];
    bank_pipe[1] <= bank_pipe[0];
  end

  logic [PTR_W:0] count;

  assign count = wr_ptr - rd_ptr;
  assign hold  = (PTR_W + 1)'(DEPTH) - count < (PTR_W + 1)'(HOLD_FREE);

endmodule
