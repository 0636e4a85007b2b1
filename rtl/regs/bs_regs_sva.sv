// Checker of the register file: APB response rules and the active bank contract.
module bs_regs_sva
  import bs_pkg::*;
#(
    parameter int NUM_STREAMS = 4
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   psel,
    input logic                                   penable,
    input logic                                   pready,
    input logic                                   pslverr,
    input bs_cfg_t [NUM_STREAMS-1:0][        1:0] cfg,
    input logic    [NUM_STREAMS-1:0]              arm_pending,
    input logic    [NUM_STREAMS-1:0]              epoch_switch,
    input logic    [NUM_STREAMS-1:0][EPOCH_W-1:0] in_epoch,
    input logic    [NUM_STREAMS-1:0][EPOCH_W-1:0] out_epoch
);

  // No transfer is accepted while the logic is in reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready);

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_stream
    bs_cfg_t               out_bank;
    bs_cfg_t               prev_bank;
    logic    [EPOCH_W-1:0] prev_epoch;
    logic                  prev_valid;

    assign out_bank = cfg[k][out_epoch[k][0]];

    always_ff @(posedge clk) begin
      prev_valid <= rst_n;
      prev_epoch <= out_epoch[k];
      prev_bank  <= out_bank;
    end

    // Ingress takes only a pending arm, so the switch never hits a draining bank
    a_switch_armed :
    assert property (@(posedge clk) disable iff (!rst_n)
        epoch_switch[k] |-> arm_pending[k] && in_epoch[k] == out_epoch[k]);

    // The bank of the output epoch holds still until the epoch moves on
    a_out_bank_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        prev_valid && out_epoch[k] == prev_epoch |-> out_bank == prev_bank);

    // Match fields are clamped on write, and only their reset value of 0 is out of range
    for (genvar b = 0; b < 2; b++) begin : g_bank
      a_match_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          cfg[k][b].match_visit_max <= MATCH_VISIT_W'(MATCH_VISIT_MAX)
          && (cfg[k][b].match_shift == '0
              || cfg[k][b].match_shift >= MATCH_SHIFT_W'(MATCH_SHIFT_MIN)));
    end
  end

endmodule

bind bs_regs bs_regs_sva #(
    .NUM_STREAMS(NUM_STREAMS)
) u_bs_regs_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pready      (pready),
    .pslverr     (pslverr),
    .cfg         (cfg),
    .arm_pending (arm_pending),
    .epoch_switch(epoch_switch),
    .in_epoch    (in_epoch),
    .out_epoch   (out_epoch)
);
