// Crossbar from the engines' lanes to the store read ports, with one bilinear
// interpolator per lane. Each store port takes the request of the engine that the claim
// table names as its owner, and every lane picks its store's answer back out at a fixed
// latency, so nothing here can stall or reorder.
module bs_sri
  import bs_pkg::*;
  import bs_sri_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int NUM_ENGINES = 3,
    parameter bit OCTAVE2_EN  = 1'b1
) (
    input logic clk,
    input logic rst_n,
    bs_claim_if.dst claim,
    bs_smp_if.sri ori_lane[NUM_ENGINES],
    bs_smp_if.sri desc_lane[NUM_ENGINES],
    bs_srd_if.rd sii_rd[NUM_STREAMS*NUM_SCALES],
    bs_srd_if.rd haar_rd[NUM_STREAMS*NUM_SCALES]
);

  localparam int NUM_STORES = NUM_STREAMS * NUM_SCALES;
  localparam int STORE_IDX_W = $clog2(NUM_STORES);
  localparam int NUM_PORTS = 1 << STORE_IDX_W;
  localparam int HAAR_DATA_W = 2 * HAAR_W;

  // Claim table
  logic [MAX_STREAMS-1:0][NUM_SCALES-1:0]               claim_valid;
  logic [MAX_STREAMS-1:0][NUM_SCALES-1:0][ENGINE_W-1:0] claim_owner;

  assign claim_valid = claim.valid;
  assign claim_owner = claim.owner;

  // Store answers, padded to a power of two
  logic [NUM_PORTS-1:0]                            sii_valid;
  logic [NUM_PORTS-1:0][1:0]                       sii_row_ok;
  logic [NUM_PORTS-1:0][1:0][1:0][      SII_W-1:0] sii_data;
  logic [NUM_PORTS-1:0]                            haar_valid;
  logic [NUM_PORTS-1:0][1:0]                       haar_row_ok;
  logic [NUM_PORTS-1:0][1:0][1:0][HAAR_DATA_W-1:0] haar_data;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_answer
    if (p < NUM_STORES) begin : g_store
      assign sii_valid[p] = sii_rd[p].rsp_valid;
      assign sii_row_ok[p] = sii_rd[p].rsp_row_ok;
      assign sii_data[p] = sii_rd[p].rsp_data;
      assign haar_valid[p] = haar_rd[p].rsp_valid;
      assign haar_row_ok[p] = haar_rd[p].rsp_row_ok;
      assign haar_data[p] = haar_rd[p].rsp_data;
    end else begin : g_none
      assign sii_valid[p] = 1'b0;
      assign sii_row_ok[p] = '0;
      assign sii_data[p] = '0;
      assign haar_valid[p] = 1'b0;
      assign haar_row_ok[p] = '0;
      assign haar_data[p] = '0;
    end
  end

  // Port requests, for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_STORES-1:0] sii_requested;
  logic [NUM_STORES-1:0] haar_requested;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar p = 0; p < NUM_STORES; p++) begin : g_requested
    assign sii_requested[p]  = sii_rd[p].req_valid;
    assign haar_requested[p] = haar_rd[p].req_valid;
  end

  // Lanes, padded to every engine number the claim table can name
  logic        [MAX_ENGINES-1:0]                  ori_valid;
  logic        [MAX_ENGINES-1:0][STORE_IDX_W-1:0] ori_store;
  logic        [MAX_ENGINES-1:0][     FTAG_W-1:0] ori_frame;
  logic signed [MAX_ENGINES-1:0][   ROWCOL_W-1:0] ori_row;
  logic signed [MAX_ENGINES-1:0][   ROWCOL_W-1:0] ori_col;
  logic        [MAX_ENGINES-1:0]                  desc_valid;
  logic        [MAX_ENGINES-1:0][STORE_IDX_W-1:0] desc_store;
  logic        [MAX_ENGINES-1:0][     FTAG_W-1:0] desc_frame;
  logic signed [MAX_ENGINES-1:0][   ROWCOL_W-1:0] desc_row;
  logic signed [MAX_ENGINES-1:0][   ROWCOL_W-1:0] desc_col;

  for (genvar e = NUM_ENGINES; e < MAX_ENGINES; e++) begin : g_no_engine
    assign ori_valid[e]  = 1'b0;
    assign ori_store[e]  = '0;
    assign ori_frame[e]  = '0;
    assign ori_row[e]    = '0;
    assign ori_col[e]    = '0;
    assign desc_valid[e] = 1'b0;
    assign desc_store[e] = '0;
    assign desc_frame[e] = '0;
    assign desc_row[e]   = '0;
    assign desc_col[e]   = '0;
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    bs_sri_lane #(
        .ENGINE_ID  (e),
        .NUM_STREAMS(NUM_STREAMS),
        .OCTAVE2_EN (OCTAVE2_EN),
        .HAAR       (1'b0),
        .DATA_W     (SII_W),
        .OUT_W      (SII_IW),
        .STORE_IDX_W(STORE_IDX_W)
    ) u_ori_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .req_valid   (ori_lane[e].req_valid),
        .req_stream  (ori_lane[e].req_stream),
        .req_scale   (ori_lane[e].req_scale),
        .req_frame   (ori_lane[e].req_frame),
        .req_u       (ori_lane[e].req_u),
        .req_v       (ori_lane[e].req_v),
        .req_last    (ori_lane[e].req_last),
        .claim_valid (claim_valid),
        .claim_owner (claim_owner),
        .port_valid  (ori_valid[e]),
        .port_store  (ori_store[e]),
        .port_frame  (ori_frame[e]),
        .port_row    (ori_row[e]),
        .port_col    (ori_col[e]),
        .store_valid (sii_valid),
        .store_row_ok(sii_row_ok),
        .store_data  (sii_data),
        .rsp_valid   (ori_lane[e].rsp_valid),
        .rsp_ok      (ori_lane[e].rsp_ok),
        .rsp_last    (ori_lane[e].rsp_last),
        .rsp_data    (ori_lane[e].rsp_data)
    );

    bs_sri_lane #(
        .ENGINE_ID  (e),
        .NUM_STREAMS(NUM_STREAMS),
        .OCTAVE2_EN (OCTAVE2_EN),
        .HAAR       (1'b1),
        .DATA_W     (HAAR_DATA_W),
        .OUT_W      (2 * HAARI_W),
        .STORE_IDX_W(STORE_IDX_W)
    ) u_desc_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .req_valid   (desc_lane[e].req_valid),
        .req_stream  (desc_lane[e].req_stream),
        .req_scale   (desc_lane[e].req_scale),
        .req_frame   (desc_lane[e].req_frame),
        .req_u       (desc_lane[e].req_u),
        .req_v       (desc_lane[e].req_v),
        .req_last    (desc_lane[e].req_last),
        .claim_valid (claim_valid),
        .claim_owner (claim_owner),
        .port_valid  (desc_valid[e]),
        .port_store  (desc_store[e]),
        .port_frame  (desc_frame[e]),
        .port_row    (desc_row[e]),
        .port_col    (desc_col[e]),
        .store_valid (haar_valid),
        .store_row_ok(haar_row_ok),
        .store_data  (haar_data),
        .rsp_valid   (desc_lane[e].rsp_valid),
        .rsp_ok      (desc_lane[e].rsp_ok),
        .rsp_last    (desc_lane[e].rsp_last),
        .rsp_data    (desc_lane[e].rsp_data)
    );
  end

  // Store port requests, steered by the claim owner
  for (genvar p = 0; p < NUM_STORES; p++) begin : g_port
    localparam int STREAM = p / NUM_SCALES;
    localparam int SCALE = p % NUM_SCALES;

    if (OCTAVE2_EN || (SCALE < 2)) begin : g_live
      logic [ENGINE_W-1:0] owner;
      logic                owned;
      logic                sii_hit;
      logic                haar_hit;

      assign owner = claim_owner[STREAM][SCALE];
      assign owned = claim_valid[STREAM][SCALE];
      assign sii_hit = owned && ori_valid[owner] && (ori_store[owner] == STORE_IDX_W'(p));
      assign haar_hit = owned && desc_valid[owner] && (desc_store[owner] == STORE_IDX_W'(p));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          sii_rd[p].req_valid  <= 1'b0;
          haar_rd[p].req_valid <= 1'b0;
        end else begin
          sii_rd[p].req_valid  <= sii_hit;
          haar_rd[p].req_valid <= haar_hit;
        end
      end

      always_ff @(posedge clk) begin
        sii_rd[p].req_frame  <= ori_frame[owner];
        sii_rd[p].req_row    <= ori_row[owner];
        sii_rd[p].req_col    <= ori_col[owner];
        haar_rd[p].req_frame <= desc_frame[owner];
        haar_rd[p].req_row   <= desc_row[owner];
        haar_rd[p].req_col   <= desc_col[owner];
      end
    end else begin : g_absent
      assign sii_rd[p].req_valid  = 1'b0;
      assign sii_rd[p].req_frame  = '0;
      assign sii_rd[p].req_row    = '0;
      assign sii_rd[p].req_col    = '0;
      assign haar_rd[p].req_valid = 1'b0;
      assign haar_rd[p].req_frame = '0;
      assign haar_rd[p].req_row   = '0;
      assign haar_rd[p].req_col   = '0;
    end
  end

endmodule
