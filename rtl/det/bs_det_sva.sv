// Checks on the detector scheduler: token queues within their depth, and a row or
// token started only into a free issue stage with no hold.
module bs_det_sva #(
    parameter int NUM_STREAMS = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [NUM_STREAMS-1:0]      tok_valid,
    input logic [NUM_STREAMS-1:0][2:0] q_count,
    input logic                        launch,
    input logic                        do_launch,
    input logic                        hold,
    input logic                        issue_free
);

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_stream
    // Token queue of four entries
    assert property (@(posedge clk) disable iff (!rst_n) q_count[k] <= 3'd4);
    assert property (@(posedge clk) disable iff (!rst_n) tok_valid[k] |-> q_count[k] < 3'd4
        || $past(
        q_count[k]
    ) != q_count[k]);
  end

  // A start needs a free issue stage and no hold, and never follows itself
  assert property (@(posedge clk) disable iff (!rst_n) do_launch |-> issue_free && !hold);
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> !do_launch);

endmodule

bind bs_det_sched bs_det_sva #(
    .NUM_STREAMS(NUM_STREAMS)
) u_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .tok_valid (tok_valid),
    .q_count   (q_count),
    .launch    (launch),
    .do_launch (do_launch),
    .hold      (hold),
    .issue_free(issue_free)
);
