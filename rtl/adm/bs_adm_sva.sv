// Checker of bs_adm: one outcome per candidate, a holding queue that never overflows and
// feeds nothing while the grid is derived, ordered rows on every head, and the threshold
// inside its limits after each update.
module bs_adm_sva
  import bs_pkg::*;
  import bs_adm_pkg::*;
#(
    localparam int HOLD_COUNT_W = $clog2(ADM_HOLD_DEPTH + 1)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           in_valid,
    input logic                           in_tok_valid,
    input logic                           feed_valid,
    input logic                           feed_tok_valid,
    input logic        [HOLD_COUNT_W-1:0] hold_count,
    input logic                           grid_busy,
    input bs_adm_evt_t                    evt,
    input logic        [  NUM_SCALES-1:0] head_valid,
    input bs_point_t   [  NUM_SCALES-1:0] heads,
    input logic                           step_valid,
    input logic                           init_load,
    input logic        [      RESP_W-1:0] th_value,
    input logic        [      RESP_W-1:0] th_max,
    input logic        [      RESP_W-1:0] th_floor
);

  logic past_step;
  logic [RESP_W-1:0] past_max;
  logic [RESP_W-1:0] past_floor;
  int derive_age;

  function automatic logic seq_le(input logic [ROWSEQ_W-1:0] a, input logic [ROWSEQ_W-1:0] b);
    logic [ROWSEQ_W-1:0] diff;
    diff = b - a;
    return !diff[ROWSEQ_W-1];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_step  <= 1'b0;
      past_max   <= '0;
      past_floor <= '0;
      derive_age <= 0;
    end else begin
      past_step  <= step_valid && !init_load;
      past_max   <= th_max;
      past_floor <= th_floor;
      derive_age <= grid_busy ? derive_age + 1 : 0;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert ((int'(evt.admitted) + int'(evt.rej_cell) + int'(evt.rej_frame) +
                             int'(evt.rej_queue)) == int'(evt.candidate));
      assert (!(in_valid && in_tok_valid));
      assert (hold_count <= HOLD_COUNT_W'(ADM_HOLD_DEPTH));
      assert (!((in_valid || in_tok_valid) && grid_busy &&
                hold_count == HOLD_COUNT_W'(ADM_HOLD_DEPTH)));
      assert (!((feed_valid || feed_tok_valid) && grid_busy));
      assert (!grid_busy || derive_age < ADM_DERIVE_CYCLES);
      for (int s = 0; s < NUM_SCALES; s++) begin
        if (head_valid[s]) begin
          assert (seq_le(heads[s].ori_top, heads[s].ori_bot));
          assert (seq_le(heads[s].desc_top, heads[s].desc_bot));
          assert (heads[s].scale == SCALE_W'(s));
        end
      end
      if (past_step) begin
        assert (th_value <= past_max);
        assert (th_value >= past_floor);
      end
    end
  end

endmodule
