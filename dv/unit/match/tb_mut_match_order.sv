// Round-robin check of the matcher's query order, bound into bs_match_order.
module tb_mut_match_order #(
    parameter int NUM_STREAMS = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [NUM_STREAMS-1:0] candidate,
    input logic [NUM_STREAMS-1:0] take
);
  int last;
  bit seen;
  int takes;
  int contested;

  // Every take after the first goes to the first candidate past the stream taken last.
  // The first take is not checked, because the order at reset is not specified.
  always @(posedge clk) begin
    if (!rst_n) begin
      seen <= 1'b0;
    end else if (take != '0) begin
      int expected;
      int taken;
      expected = -1;
      taken = -1;
      for (int i = NUM_STREAMS; i >= 1; i--) begin
        if (candidate[(last+i)%NUM_STREAMS]) expected = (last + i) % NUM_STREAMS;
      end
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (take[k]) taken = k;
      end
      if ($countones(take) != 1 || (take & ~candidate) != '0) begin
        $display("TEST FAILED: order take %b with candidates %b", take, candidate);
        $fatal(1);
      end
      if (seen && taken != expected) begin
        $display("TEST FAILED: order took stream %0d after stream %0d with candidates %b", taken,
                 last, candidate);
        $fatal(1);
      end
      if (seen) takes <= takes + 1;
      if (seen && $countones(candidate) > 1) contested <= contested + 1;
      last <= taken;
      seen <= 1'b1;
    end
  end

  // A run that never offers two candidates at once checks nothing
  final begin
    $display("round robin: %0d takes checked, %0d with more than one candidate", takes, contested);
    if (contested == 0) $display("TEST FAILED: no take with more than one candidate");
  end
endmodule

bind bs_match_order tb_mut_match_order #(
    .NUM_STREAMS(NUM_STREAMS)
) u_round_robin (
    .clk      (clk),
    .rst_n    (rst_n),
    .candidate(candidate),
    .take     (take)
);
