// One engine lane of the crossbar. We register the request, decide whether it is granted
// or constant, hand it to the store port multiplexers, pick the store's answer out of
// the response array at the fixed store latency and interpolate it in four stages.
module bs_sri_lane
  import bs_pkg::*;
  import bs_sri_pkg::*;
#(
    parameter int ENGINE_ID = 0,
    parameter int NUM_STREAMS = 4,
    parameter bit OCTAVE2_EN = 1'b1,
    parameter bit HAAR = 1'b0,
    parameter int DATA_W = SII_W,
    parameter int OUT_W = SII_IW,
    parameter int STORE_IDX_W = 4,
    localparam int NUM_PORTS = 1 << STORE_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // Lane request
    input logic                          req_valid,
    input logic        [   STREAM_W-1:0] req_stream,
    input logic        [    SCALE_W-1:0] req_scale,
    input logic        [     FTAG_W-1:0] req_frame,
    input logic signed [SMP_COORD_W-1:0] req_u,
    input logic signed [SMP_COORD_W-1:0] req_v,
    input logic                          req_last,

    // Claim table
    input logic [MAX_STREAMS-1:0][NUM_SCALES-1:0]               claim_valid,
    input logic [MAX_STREAMS-1:0][NUM_SCALES-1:0][ENGINE_W-1:0] claim_owner,

    // Granted store request, one cycle after the lane request
    output logic                          port_valid,
    output logic        [STORE_IDX_W-1:0] port_store,
    output logic        [     FTAG_W-1:0] port_frame,
    output logic signed [   ROWCOL_W-1:0] port_row,
    output logic signed [   ROWCOL_W-1:0] port_col,

    // Store responses, all ports
    input logic [NUM_PORTS-1:0]                       store_valid,
    input logic [NUM_PORTS-1:0][1:0]                  store_row_ok,
    input logic [NUM_PORTS-1:0][1:0][1:0][DATA_W-1:0] store_data,

    // Lane response
    output logic             rsp_valid,
    output logic             rsp_ok,
    output logic             rsp_last,
    output logic [OUT_W-1:0] rsp_data
);

  localparam int ZERO_EDGE = HAAR ? -3 : -2;
  localparam int WAIT_STAGES = STORE_RD_LAT + 1;

  typedef struct packed {
    logic                   last;
    logic                   zero;
    logic                   granted;
    logic [STORE_IDX_W-1:0] store;
    logic [SMP_FRAC_W-1:0]  fu;
    logic [SMP_FRAC_W-1:0]  fv;
  } track_t;

  // Request register
  logic                         q_valid;
  logic                         q_last;
  logic                         q_zero;
  logic                         q_exists;
  logic        [  STREAM_W-1:0] q_stream;
  logic        [   SCALE_W-1:0] q_scale;
  logic        [    FTAG_W-1:0] q_frame;
  logic signed [  ROWCOL_W-1:0] q_row;
  logic signed [  ROWCOL_W-1:0] q_col;
  logic        [SMP_FRAC_W-1:0] q_fu;
  logic        [SMP_FRAC_W-1:0] q_fv;
  logic                         req_exists;
  logic signed [  ROWCOL_W-1:0] req_row;
  logic signed [  ROWCOL_W-1:0] req_col;

  assign req_row = ROWCOL_W'(req_v >>> SMP_FRAC_W);
  assign req_col = ROWCOL_W'(req_u >>> SMP_FRAC_W);
  assign req_exists = (32'(req_stream) < NUM_STREAMS) && (OCTAVE2_EN || (req_scale < 2'd2));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_valid <= 1'b0;
    end else begin
      q_valid <= req_valid;
    end
  end

  always_ff @(posedge clk) begin
    q_last <= req_last;
    q_zero <= (req_row <= ROWCOL_W'(ZERO_EDGE)) || (req_col <= ROWCOL_W'(ZERO_EDGE));
    q_exists <= req_exists;
    q_stream <= req_stream;
    q_scale <= req_scale;
    q_frame <= req_frame;
    q_row <= req_row;
    q_col <= req_col;
    q_fu <= req_u[SMP_FRAC_W-1:0];
    q_fv <= req_v[SMP_FRAC_W-1:0];
  end

  // Grant by the claim table
  logic granted;

  assign granted = q_exists && claim_valid[q_stream][q_scale] &&
      (claim_owner[q_stream][q_scale] == ENGINE_W'(ENGINE_ID));

  assign port_valid = q_valid && granted && !q_zero;
  assign port_store = STORE_IDX_W'({q_stream, q_scale});
  assign port_frame = q_frame;
  assign port_row = q_row;
  assign port_col = q_col;

  // Wait for the store
  logic track_valid[WAIT_STAGES];
  track_t track[WAIT_STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < WAIT_STAGES; i++) begin
        track_valid[i] <= 1'b0;
      end
    end else begin
      track_valid[0] <= q_valid;
      for (int i = 1; i < WAIT_STAGES; i++) begin
        track_valid[i] <= track_valid[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    track[0] <= '{
        last: q_last,
        zero: q_zero,
        granted: granted,
        store: port_store,
        fu: q_fu,
        fv: q_fv
    };
    for (int i = 1; i < WAIT_STAGES; i++) begin
      track[i] <= track[i-1];
    end
  end

  // Store answer
  track_t                                   answer;
  logic                                     data_valid;
  logic                                     data_ok;
  logic                                     data_last;
  logic   [SMP_FRAC_W-1:0]                  data_fu;
  logic   [SMP_FRAC_W-1:0]                  data_fv;
  logic   [           1:0][1:0][DATA_W-1:0] data_block;

  assign answer = track[WAIT_STAGES-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_valid <= 1'b0;
    end else begin
      data_valid <= track_valid[WAIT_STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    data_last <= answer.last;
    data_fu   <= answer.fu;
    data_fv   <= answer.fv;
    if (answer.zero) begin
      data_ok <= 1'b1;
      data_block <= '0;
    end else begin
      data_ok <= answer.granted && store_valid[answer.store] && (&store_row_ok[answer.store]);
      data_block <= store_data[answer.store];
    end
  end

  // Interpolation
  logic [INTERP_LAT-1:0] interp_valid;
  logic [INTERP_LAT-1:0] interp_ok;
  logic [INTERP_LAT-1:0] interp_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      interp_valid <= '0;
    end else begin
      interp_valid <= {interp_valid[INTERP_LAT-2:0], data_valid};
    end
  end

  always_ff @(posedge clk) begin
    interp_ok   <= {interp_ok[INTERP_LAT-2:0], data_ok};
    interp_last <= {interp_last[INTERP_LAT-2:0], data_last};
  end

  assign rsp_valid = interp_valid[INTERP_LAT-1];
  assign rsp_ok    = interp_ok[INTERP_LAT-1];
  assign rsp_last  = interp_last[INTERP_LAT-1];

  if (HAAR) begin : g_haar
    bs_sri_haar_interp u_interp (
        .clk  (clk),
        .fu   (data_fu),
        .fv   (data_fv),
        .block(data_block),
        .value(rsp_data)
    );
  end else begin : g_sii
    bs_sri_sii_interp u_interp (
        .clk  (clk),
        .fu   (data_fu),
        .fv   (data_fv),
        .block(data_block),
        .value(rsp_data)
    );
  end

endmodule
