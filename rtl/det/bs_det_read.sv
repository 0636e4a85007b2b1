// Beat issue and window read of the detector. A started row issues one beat a cycle,
// reads the word of every line-buffer slot of its stream, and turns the 57 slots into the
// 52 window rows with a six-level rotator. Rows above the frame read as zero.
module bs_det_read
  import bs_pkg::*;
  import bs_det_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int DET_LANES = 2,
    localparam int SID_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input  logic                                                              clk,
    input  logic                                                              rst_n,
    input  logic                                                              launch,
    input  logic                                                              launch_tok,
    input  logic         [      SID_W-1:0]                                    launch_stream,
    input  logic         [      POS_W-1:0]                                    launch_y,
    input  logic         [  LB_SLOT_W-1:0]                                    launch_slot,
    input  logic         [      POS_W-1:0]                                    launch_width,
    input  logic         [      POS_W-1:0]                                    launch_rows,
    input  bs_tok_t                                                           launch_token,
    output logic                                                              issue_free,
    output logic         [NUM_STREAMS-1:0]                                    rd_en,
    output logic         [      POS_W-2:0]                                    rd_word,
    input  logic         [NUM_STREAMS-1:0][ LB_SLOTS-1:0][     1:0][LB_W-1:0] rd_data,
    output bs_det_beat_t                                                      beat_out,
    output logic         [   WIN_ROWS-1:0][DET_LANES-1:0][LB_W-1:0]           rows_out
);

  localparam int FILL = fill_beats(DET_LANES);
  localparam int ROT_LEVELS = 6;

  // Issue
  logic                     busy;
  logic                     row_tok;
  bs_det_beat_t             row;
  logic         [  POS_W:0] beat_idx;
  logic         [  POS_W:0] beat_last;
  logic         [POS_W-1:0] words;
  logic         [  POS_W:0] beat_last_d;

  assign beat_last_d = ((DET_LANES == 2) ? (POS_W + 1)'((launch_width + 1'b1) >> 1)
      : (POS_W + 1)'(launch_width)) + (POS_W + 1)'(FILL - 1);
  assign issue_free = !busy || (!row_tok && beat_idx == beat_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      row_tok <= 1'b0;
      beat_idx <= '0;
      beat_last <= '0;
      words <= '0;
      row <= '0;
    end else if (launch) begin
      busy <= 1'b1;
      row_tok <= launch_tok;
      beat_idx <= '0;
      beat_last <= launch_tok ? '0 : beat_last_d;
      words <= POS_W'((launch_width + 1'b1) >> 1);
      row.stream <= STREAM_W'(launch_stream);
      row.y <= launch_y;
      row.base <= (launch_slot >= LB_SLOT_W'(WIN_ABOVE)) ? launch_slot - LB_SLOT_W'(WIN_ABOVE)
          : launch_slot + LB_SLOT_W'(LB_SLOTS - WIN_ABOVE);
      row.width <= launch_width;
      row.rows <= launch_rows;
      row.tok <= launch_token;
    end else if (busy) begin
      if (row_tok || beat_idx == beat_last) begin
        busy <= 1'b0;
      end else begin
        beat_idx <= beat_idx + 1'b1;
      end
    end
  end

  // Beat descriptor
  bs_det_beat_t beat_s0;
  logic [POS_W-1:0] word_s0;

  always_comb begin
    beat_s0 = row;
    beat_s0.valid = busy && !row_tok;
    beat_s0.tok_valid = busy && row_tok;
    beat_s0.first = (beat_idx == '0);
    beat_s0.last = (beat_idx == beat_last);
    beat_s0.beat = beat_idx;
    word_s0 = (DET_LANES == 2) ? beat_idx[POS_W-1:0] : beat_idx[POS_W:1];
    beat_s0.half = beat_idx[0];
    beat_s0.word_ok = (word_s0 < words);
  end

  always_comb begin
    rd_word = word_s0[POS_W-2:0];
    for (int k = 0; k < NUM_STREAMS; k++) begin
      rd_en[k] = beat_s0.valid && beat_s0.word_ok && (SID_W'(row.stream) == SID_W'(k));
    end
  end

  bs_det_beat_t beat_s1;
  bs_det_beat_t beat_s2;
  bs_det_beat_t beat_s3;
  bs_det_beat_t beat_s4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_s1  <= '0;
      beat_s2  <= '0;
      beat_s3  <= '0;
      beat_s4  <= '0;
      beat_out <= '0;
    end else begin
      beat_s1  <= beat_s0;
      beat_s2  <= beat_s1;
      beat_s3  <= beat_s2;
      beat_s4  <= beat_s3;
      beat_out <= beat_s4;
    end
  end

  // Stream and column select, three cycles after the read. One lane takes its column
  // here, so the rotator is only as wide as the lanes.
  logic [LB_SLOTS-1:0][DET_LANES-1:0][LB_W-1:0] slots_s4;

  always_ff @(posedge clk) begin
    for (int i = 0; i < LB_SLOTS; i++) begin
      for (int j = 0; j < DET_LANES; j++) begin
        if (!beat_s3.word_ok) begin
          slots_s4[i][j] <= '0;
        end else if (DET_LANES == 1) begin
          slots_s4[i][j] <= rd_data[beat_s3.stream][i][beat_s3.half];
        end else begin
          slots_s4[i][j] <= rd_data[beat_s3.stream][i][j];
        end
      end
    end
  end

  // Window rotation
  logic [ROT_LEVELS:0][LB_SLOTS-1:0][DET_LANES-1:0][LB_W-1:0] rot;

  assign rot[0] = slots_s4;

  for (genvar level = 0; level < ROT_LEVELS; level++) begin : g_rot
    for (genvar i = 0; i < LB_SLOTS; i++) begin : g_slot
      assign rot[level+1][i] = beat_s4.base[level] ? rot[level][(i+(1<<level))%LB_SLOTS]
          : rot[level][i];
    end
  end

  // Window rows, only those a filter takes
  always_ff @(posedge clk) begin
    for (int i = 0; i < WIN_ROWS; i++) begin
      for (int j = 0; j < DET_LANES; j++) begin
        if (!row_used(i) || beat_s4.y + POS_W'(i) < POS_W'(WIN_ABOVE)) begin
          rows_out[i][j] <= '0;
        end else begin
          rows_out[i][j] <= rot[ROT_LEVELS][i][j];
        end
      end
    end
  end

endmodule
