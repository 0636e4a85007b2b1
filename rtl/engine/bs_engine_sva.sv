// Checker of bs_engine: dispatch only while ready, and the upright build never reports
// orientation reads.
module bs_engine_sva
  import bs_pkg::*;
#(
    parameter bit ORIENT_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic disp_valid,
    input logic disp_ready,
    // Checked only in the upright build
    /* verilator lint_off UNUSEDSIGNAL */
    input logic sii_done,
    input logic ori_req_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic busy
);
  a_dispatch_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) disp_valid |-> disp_ready);
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !disp_ready);
  a_busy_after_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n) disp_valid |=> busy);

  if (!ORIENT_EN) begin : g_upright
    a_no_sii_done :
    assert property (@(posedge clk) disable iff (!rst_n) !sii_done);
    a_no_ori_reads :
    assert property (@(posedge clk) disable iff (!rst_n) !ori_req_valid);
  end
endmodule
