// Checker of one crossbar lane, bound into bs_sri_lane
module bs_sri_sva
  import bs_pkg::*;
  import bs_sri_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    input logic req_last,
    input logic q_valid,
    input logic q_zero,
    input logic granted,
    input logic port_valid,
    input logic rsp_valid,
    input logic rsp_last
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Cycles since reset, so that history from before it is not checked
  logic [3:0] settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
    end else if (settled != 4'(SRI_LAT)) begin
      settled <= settled + 1'b1;
    end
  end

  // Every read that needs a store goes to a store the engine has claimed
  a_granted :
  assert property (q_valid && !q_zero |-> granted)
  else $error("lane read of a store its engine has not claimed");

  a_port_only_granted :
  assert property (port_valid |-> q_valid && granted && !q_zero);

  // Fixed latency, in order, nothing lost or invented
  logic [SRI_LAT-1:0] req_history;
  logic [SRI_LAT-1:0] last_history;

  always_ff @(posedge clk) begin
    req_history  <= {req_history[SRI_LAT-2:0], req_valid};
    last_history <= {last_history[SRI_LAT-2:0], req_last};
  end

  a_latency :
  assert property ((settled == 4'(SRI_LAT)) |-> (rsp_valid == req_history[SRI_LAT-1]))
  else $error("lane answer not exactly SRI_LAT cycles after its request");

  a_last :
  assert property ((settled == 4'(SRI_LAT)) && rsp_valid |-> (rsp_last == last_history[SRI_LAT-1]));

endmodule

bind bs_sri_lane bs_sri_sva u_sri_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .req_valid (req_valid),
    .req_last  (req_last),
    .q_valid   (q_valid),
    .q_zero    (q_zero),
    .granted   (granted),
    .port_valid(port_valid),
    .rsp_valid (rsp_valid),
    .rsp_last  (rsp_last)
);
