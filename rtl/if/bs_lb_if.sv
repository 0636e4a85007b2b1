// Line buffer of one stream, written by bs_iig and read only by bs_det.
interface bs_lb_if;
  import bs_pkg::*;

  localparam int LB_SLOTS = 57;

  logic                              rd_en;
  logic [POS_W-2:0]                  rd_word;
  logic [LB_SLOTS-1:0][1:0][LB_W-1:0] rd_data;

  logic                              row_valid;
  logic [POS_W-1:0]                  rows_done;
  logic                              tok_valid;
  bs_tok_t                           tok;

  modport iig(input rd_en, rd_word, output rd_data, row_valid, rows_done, tok_valid, tok);
  modport det(output rd_en, rd_word, input rd_data, row_valid, rows_done, tok_valid, tok);
endinterface
