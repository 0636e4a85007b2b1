// Shared suppression stage. Response rows are searched for 3x3x3 maxima per octave, the
// maxima and frame tokens queue in order, and the sub-pixel solve refines one a clock.
// The threshold is applied at the end, where the frame state of every stream is kept. After
// an end token the queue waits until that stream's admission unit has published the next
// frame's threshold. Row numbers come with the responses, so the height bound is not used.
/* verilator lint_off UNUSEDPARAM */
module bs_nms
  import bs_pkg::*;
  import bs_nms_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int MAX_WIDTH   = 1280,
    parameter int MAX_HEIGHT  = 800,
    parameter bit OCTAVE2_EN  = 1'b1,
    parameter int DET_LANES   = 2
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input bs_cfg_t       [NUM_STREAMS-1:0][1:0] cfg,
          bs_resp_if.dst                        resp,
          bs_th_if.dst                          th   [NUM_STREAMS],
          bs_cand_if.src                        cand [NUM_STREAMS]
);
  /* verilator lint_on UNUSEDPARAM */

  // A two-lane row can carry up to one entry a beat more than the solve takes, so the
  // queue must hold one widest row beyond the hold level.
  localparam int HOLD_FREE = (DET_LANES == 2) ? MAX_WIDTH / 2 + 64 : 64;
  localparam int FIFO_DEPTH = 1 << $clog2(HOLD_FREE + 256);


  // Maxima search
  bs_nms_ent_t ent1;
  bs_nms_ent_t ent2;
  logic        hold;

  bs_nms_rows #(
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_WIDTH  (MAX_WIDTH),
      .OCTAVE2_EN (OCTAVE2_EN),
      .DET_LANES  (DET_LANES)
  ) u_rows (
      .clk  (clk),
      .rst_n(rst_n),
      .hold (hold),
      .resp (resp),
      .ent1 (ent1),
      .ent2 (ent2)
  );

  // Queue
  bs_nms_ent_t head;
  logic        head_valid;
  logic        th_wait;

  bs_nms_fifo #(
      .DEPTH    (FIFO_DEPTH),
      .HOLD_FREE(HOLD_FREE)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .ent1      (ent1),
      .ent1_valid(ent1.valid),
      .ent2      (ent2),
      .ent2_valid(ent2.valid),
      .pause     (th_wait),
      .hold      (hold),
      .head      (head),
      .head_valid(head_valid)
  );

  // Sub-pixel solve
  bs_nms_meta_t               sol_meta;
  logic                       sol_valid;
  logic                       sol_accept;
  logic         [COORD_W-1:0] sol_x;
  logic         [COORD_W-1:0] sol_y;
  logic         [SIGMA_W-1:0] sol_sigma;

  bs_nms_solve u_solve (
      .clk       (clk),
      .rst_n     (rst_n),
      .ent       (head),
      .ent_valid (head_valid),
      .out_meta  (sol_meta),
      .out_valid (sol_valid),
      .out_accept(sol_accept),
      .out_x     (sol_x),
      .out_y     (sol_y),
      .out_sigma (sol_sigma)
  );

  // Threshold wait. An end token of frame f read from the queue stops the queue until
  // th.frame of its stream reads f + 1, which bs_adm sets with the new threshold. Nothing
  // of that stream passes meanwhile, so only that update can move the tag.
  logic [NUM_STREAMS-1:0][FTAG_W-1:0] th_frame;
  logic [   STREAM_W-1:0]             wait_stream;
  logic [     FTAG_W-1:0]             wait_frame;
  logic                               th_landed;

  always_comb begin
    th_landed = 1'b0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (wait_stream == STREAM_W'(k) && th_frame[k] == wait_frame) begin
        th_landed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      th_wait <= 1'b0;
      wait_stream <= '0;
      wait_frame <= '0;
    end else if (head_valid && head.is_tok && head.tok.eof) begin
      th_wait <= 1'b1;
      wait_stream <= head.stream;
      wait_frame <= head.tok.frame + 1'b1;
    end else if (th_landed) begin
      th_wait <= 1'b0;
    end
  end

  // Frame state per stream, threshold and output
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_out
    logic               mine;
    logic               seen;
    logic [EPOCH_W-1:0] last_epoch;
    logic               use_init;
    logic [ RESP_W-1:0] th_init;
    logic [ FTAG_W-1:0] frame;
    logic [ RESP_W-1:0] threshold;

    assign th_frame[k] = th[k].frame;
    assign mine = sol_valid && (sol_meta.stream == STREAM_W'(k));
    assign threshold = use_init ? th_init : th[k].threshold;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        seen <= 1'b0;
        last_epoch <= '0;
        use_init <= 1'b0;
        th_init <= '0;
        frame <= '0;
        cand[k].valid <= 1'b0;
        cand[k].tok_valid <= 1'b0;
      end else begin
        cand[k].valid <= mine && !sol_meta.is_tok && sol_accept && (sol_meta.c > threshold);
        cand[k].tok_valid <= mine && sol_meta.is_tok;
        if (mine && sol_meta.is_tok && !sol_meta.tok.eof) begin
          seen <= 1'b1;
          last_epoch <= sol_meta.tok.epoch;
          use_init <= !seen || (sol_meta.tok.epoch != last_epoch);
          th_init <= cfg[k][sol_meta.tok.epoch[0]].th_init;
          frame <= sol_meta.tok.frame;
        end
      end
      cand[k].tok <= sol_meta.tok;
      cand[k].cand.scale <= sol_meta.scale;
      cand[k].cand.frame <= frame;
      cand[k].cand.x <= sol_x;
      cand[k].cand.y <= sol_y;
      cand[k].cand.sigma <= sol_sigma;
      cand[k].cand.response <= sol_meta.c;
      cand[k].cand.lap_sign <= sol_meta.lap;
    end
  end

endmodule
