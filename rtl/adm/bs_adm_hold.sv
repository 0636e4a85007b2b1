// Holding queue ahead of the admission pipeline. Candidates and tokens pass straight
// through while it is empty and not stalled. While the grid of a new epoch is derived they
// are kept in arrival order, and once the stall ends they leave one a cycle, so each is
// handled as if it had arrived that much later.
module bs_adm_hold
  import bs_pkg::*;
#(
    parameter  int DEPTH   = 10,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  bs_cand_t               in_cand,
    input  logic                   in_tok_valid,
    input  bs_tok_t                in_tok,
    input  logic                   stall,
    output logic                   out_valid,
    output bs_cand_t               out_cand,
    output logic                   out_tok_valid,
    output bs_tok_t                out_tok,
    output logic     [COUNT_W-1:0] count
);

  localparam int TOK_PAD_W = $bits(bs_cand_t) - $bits(bs_tok_t);

  // A token is kept in the low bits of a candidate's field
  typedef struct packed {
    logic     is_tok;
    bs_cand_t body;
  } hold_entry_t;

  hold_entry_t entries[DEPTH];
  hold_entry_t head;
  hold_entry_t arrival;
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic arrive;
  logic empty;
  logic leave;
  logic push;

  assign arrive = in_valid || in_tok_valid;
  assign empty = count == '0;
  assign leave = !stall && !empty;
  assign push = arrive && (stall || !empty);

  assign arrival.is_tok = in_tok_valid;
  assign arrival.body = in_tok_valid ? bs_cand_t'({{TOK_PAD_W{1'b0}}, in_tok}) : in_cand;
  assign head = entries[rd_ptr];

  // Output: the head, or the arrival itself when nothing waits
  always_comb begin
    if (!empty) begin
      out_valid = leave && !head.is_tok;
      out_tok_valid = leave && head.is_tok;
      out_cand = head.body;
      out_tok = bs_tok_t'(head.body[$bits(bs_tok_t)-1:0]);
    end else begin
      out_valid = in_valid && !stall;
      out_tok_valid = in_tok_valid && !stall;
      out_cand = in_cand;
      out_tok = in_tok;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entries[wr_ptr] <= arrival;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      end
      if (leave) begin
        rd_ptr <= (rd_ptr == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      end
      count <= count + COUNT_W'(push) - COUNT_W'(leave);
    end
  end

endmodule
