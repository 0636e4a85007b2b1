// Checker of the store read ports, bound into bs_sri
module bs_sri_port_sva
  import bs_pkg::*;
#(
    parameter int NUM_STORES = 16
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [MAX_STREAMS-1:0][NUM_SCALES-1:0] claim_valid,
    input logic [ NUM_STORES-1:0]                 sii_req,
    input logic [ NUM_STORES-1:0]                 sii_rsp,
    input logic [ NUM_STORES-1:0]                 haar_req,
    input logic [ NUM_STORES-1:0]                 haar_rsp
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Cycles since reset, so that history from before it is not checked
  logic [2:0] settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
    end else if (settled != 3'(STORE_RD_LAT + 1)) begin
      settled <= settled + 1'b1;
    end
  end

  // Claims one cycle back, and requests STORE_RD_LAT cycles back
  logic [MAX_STREAMS-1:0][NUM_SCALES-1:0] claim_before;
  logic [ NUM_STORES-1:0]                 sii_history  [STORE_RD_LAT];
  logic [ NUM_STORES-1:0]                 haar_history [STORE_RD_LAT];

  always_ff @(posedge clk) begin
    claim_before <= claim_valid;
    sii_history[0] <= sii_req;
    haar_history[0] <= haar_req;
    for (int i = 1; i < STORE_RD_LAT; i++) begin
      sii_history[i]  <= sii_history[i-1];
      haar_history[i] <= haar_history[i-1];
    end
  end

  for (genvar p = 0; p < NUM_STORES; p++) begin : g_port
    localparam int STREAM = p / NUM_SCALES;
    localparam int SCALE = p % NUM_SCALES;

    // A store is read only while it is claimed, one cycle after the claim was checked
    a_sii_claimed :
    assert property ((settled != 0) && sii_req[p] |-> claim_before[STREAM][SCALE]);

    a_haar_claimed :
    assert property ((settled != 0) && haar_req[p] |-> claim_before[STREAM][SCALE]);

    // The store answers every read after exactly STORE_RD_LAT cycles
    a_sii_answer :
    assert property ((settled == 3'(STORE_RD_LAT + 1)) |->
        (sii_rsp[p] == sii_history[STORE_RD_LAT-1][p]))
    else $error("SII store port %0d broke its read latency", p);

    a_haar_answer :
    assert property ((settled == 3'(STORE_RD_LAT + 1)) |->
        (haar_rsp[p] == haar_history[STORE_RD_LAT-1][p]))
    else $error("Haar store port %0d broke its read latency", p);
  end

endmodule

bind bs_sri bs_sri_port_sva #(
    .NUM_STORES(NUM_STORES)
) u_port_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .claim_valid(claim_valid),
    .sii_req    (sii_requested),
    .sii_rsp    (sii_valid[NUM_STORES-1:0]),
    .haar_req   (haar_requested),
    .haar_rsp   (haar_valid[NUM_STORES-1:0])
);
