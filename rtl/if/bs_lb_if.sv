// Line buffer of one stream, written by bs_iig and read only by bs_det. Read data of all
// slots appears three cycles after rd_en. Tokens and done_seq move only after the rows they
// describe are written.
interface bs_lb_if;
  import bs_pkg::*;

  localparam int LB_SLOTS = 57;
  localparam int LB_SLOT_W = 6;
  localparam int WORD_W = POS_W - 1;

  // Read port, one word address for every slot
  logic                                       rd_en;
  logic    [       WORD_W-1:0]                rd_word;
  logic    [     LB_SLOTS-1:0][1:0][LB_W-1:0] rd_data;

  // Ingress progress
  logic    [     ROWSEQ_W-1:0]                line_seq;
  logic    [     ROWSEQ_W-1:0]                done_seq;
  logic    [LINE_PERIOD_W-1:0]                period;

  // Frame tokens, with the first row's sequence number and slot and the frame size
  logic                                       tok_valid;
  bs_tok_t                                    tok;
  logic    [     ROWSEQ_W-1:0]                tok_seq;
  logic    [    LB_SLOT_W-1:0]                tok_slot;
  logic    [        POS_W-1:0]                tok_width;
  logic    [        POS_W-1:0]                tok_height;

  // Token popped by the detector
  logic                                       tok_pop;

  modport iig(
      input rd_en, rd_word,
      output rd_data, line_seq, done_seq, period,
      output tok_valid, tok, tok_seq, tok_slot, tok_width, tok_height,
      input tok_pop
  );
  modport det(
      output rd_en, rd_word,
      input rd_data, line_seq, done_seq, period,
      input tok_valid, tok, tok_seq, tok_slot, tok_width, tok_height,
      output tok_pop
  );
endinterface
