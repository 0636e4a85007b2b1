// Shared Hessian detector. The scheduler starts one row or frame token at a time, the
// reader turns the stream's line buffer into window rows, and six filters produce the
// response maps. The output stage marks responses whose filter leaves the frame.
// The frame size limits are carried by the line-buffer tokens and the interfaces, so the
// two size parameters are not used inside.
/* verilator lint_off UNUSEDPARAM */
module bs_det
  import bs_pkg::*;
  import bs_det_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int MAX_WIDTH   = 1280,
    parameter int MAX_HEIGHT  = 800,
    parameter bit OCTAVE2_EN  = 1'b1,
    parameter int DET_LANES   = 2
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  bs_cfg_t       [NUM_STREAMS-1:0][1:0] cfg,
           bs_lb_if.det                          lb     [NUM_STREAMS],
           bs_resp_if.src                        resp,
    output logic          [NUM_STREAMS-1:0]      overrun
);
  /* verilator lint_on UNUSEDPARAM */

  localparam int SID_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int FILTER_LAT = 10;
  localparam int FILL = fill_beats(DET_LANES);
  localparam int NUM_MAPS = OCTAVE2_EN ? MAPS : 4;

  // Frame geometry comes with the line-buffer tokens, so the banks are not read here.
  /* verilator lint_off UNUSEDSIGNAL */
  bs_cfg_t [NUM_STREAMS-1:0][1:0] cfg_unused;
  assign cfg_unused = cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Line buffer ports
  logic    [NUM_STREAMS-1:0][     ROWSEQ_W-1:0]                done_seq;
  logic    [NUM_STREAMS-1:0][     ROWSEQ_W-1:0]                line_seq;
  logic    [NUM_STREAMS-1:0][LINE_PERIOD_W-1:0]                period;
  logic    [NUM_STREAMS-1:0]                                   tok_valid;
  bs_tok_t [NUM_STREAMS-1:0]                                   tok;
  logic    [NUM_STREAMS-1:0][     ROWSEQ_W-1:0]                tok_seq;
  logic    [NUM_STREAMS-1:0][    LB_SLOT_W-1:0]                tok_slot;
  logic    [NUM_STREAMS-1:0][        POS_W-1:0]                tok_width;
  logic    [NUM_STREAMS-1:0][        POS_W-1:0]                tok_height;
  logic    [NUM_STREAMS-1:0]                                   rd_en;
  logic    [      POS_W-2:0]                                   rd_word;
  logic    [NUM_STREAMS-1:0][     LB_SLOTS-1:0][1:0][LB_W-1:0] rd_data;

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_lb
    assign lb[k].rd_en = rd_en[k];
    assign lb[k].rd_word = rd_word;
    assign rd_data[k] = lb[k].rd_data;
    assign done_seq[k] = lb[k].done_seq;
    assign line_seq[k] = lb[k].line_seq;
    assign period[k] = lb[k].period;
    assign tok_valid[k] = lb[k].tok_valid;
    assign tok[k] = lb[k].tok;
    assign tok_seq[k] = lb[k].tok_seq;
    assign tok_slot[k] = lb[k].tok_slot;
    assign tok_width[k] = lb[k].tok_width;
    assign tok_height[k] = lb[k].tok_height;
  end

  // Scheduler
  logic                    launch;
  logic                    launch_tok;
  logic    [    SID_W-1:0] launch_stream;
  logic    [    POS_W-1:0] launch_y;
  logic    [LB_SLOT_W-1:0] launch_slot;
  logic    [    POS_W-1:0] launch_width;
  logic    [    POS_W-1:0] launch_rows;
  bs_tok_t                 launch_token;
  logic                    issue_free;

  bs_det_sched #(
      .NUM_STREAMS(NUM_STREAMS),
      .DET_LANES  (DET_LANES)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .done_seq     (done_seq),
      .line_seq     (line_seq),
      .period       (period),
      .tok_valid    (tok_valid),
      .tok          (tok),
      .tok_seq      (tok_seq),
      .tok_slot     (tok_slot),
      .tok_width    (tok_width),
      .tok_height   (tok_height),
      .issue_free   (issue_free),
      .hold         (resp.hold),
      .launch       (launch),
      .launch_tok   (launch_tok),
      .launch_stream(launch_stream),
      .launch_y     (launch_y),
      .launch_slot  (launch_slot),
      .launch_width (launch_width),
      .launch_rows  (launch_rows),
      .launch_token (launch_token),
      .overrun      (overrun)
  );

  // Token pops, returned to each stream's ingress, which counts the tokens it has sent and
  // refuses a frame that would not fit in the queue
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_pop
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lb[k].tok_pop <= 1'b0;
      end else begin
        lb[k].tok_pop <= launch_tok && (launch_stream == SID_W'(k));
      end
    end
  end

  // Window read
  bs_det_beat_t                                         beat_in;
  logic         [WIN_ROWS-1:0][DET_LANES-1:0][LB_W-1:0] rows;

  bs_det_read #(
      .NUM_STREAMS(NUM_STREAMS),
      .DET_LANES  (DET_LANES)
  ) u_read (
      .clk          (clk),
      .rst_n        (rst_n),
      .launch       (launch),
      .launch_tok   (launch_tok),
      .launch_stream(launch_stream),
      .launch_y     (launch_y),
      .launch_slot  (launch_slot),
      .launch_width (launch_width),
      .launch_rows  (launch_rows),
      .launch_token (launch_token),
      .issue_free   (issue_free),
      .rd_en        (rd_en),
      .rd_word      (rd_word),
      .rd_data      (rd_data),
      .beat_out     (beat_in),
      .rows_out     (rows)
  );

  // Filters
  logic [MAPS-1:0][DET_LANES-1:0][RESP_W-1:0] map_resp;
  logic [MAPS-1:0][DET_LANES-1:0]             map_lap;

  for (genvar m = 0; m < NUM_MAPS; m++) begin : g_filter
    bs_det_filter #(
        .L        (filter_size(m)),
        .LANES    (DET_LANES),
        .EVEN_ONLY(m >= 4)
    ) u_filter (
        .clk  (clk),
        .first(beat_in.first),
        .rows (rows),
        .resp (map_resp[m]),
        .lap  (map_lap[m])
    );
  end

  for (genvar m = NUM_MAPS; m < MAPS; m++) begin : g_no_filter
    assign map_resp[m] = '0;
    assign map_lap[m]  = '0;
  end

  // Beat descriptors beside the filters
  bs_det_beat_t [FILTER_LAT-1:0] beat_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_pipe <= '0;
    end else begin
      beat_pipe[0] <= beat_in;
      for (int i = 1; i < FILTER_LAT; i++) begin
        beat_pipe[i] <= beat_pipe[i-1];
      end
    end
  end

  // Output
  /* verilator lint_off UNUSEDSIGNAL */
  bs_det_beat_t beat_o;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [POS_W-1:0] x_o;
  logic [DET_LANES-1:0][MAPS-1:0] ok_o;

  assign beat_o = beat_pipe[FILTER_LAT-1];
  assign x_o = (DET_LANES == 2) ? {beat_o.beat[POS_W-2:0] - (POS_W - 1)'(FILL), 1'b0}
      : beat_o.beat[POS_W-1:0] - POS_W'(FILL);

  always_comb begin
    for (int j = 0; j < DET_LANES; j++) begin
      for (int m = 0; m < MAPS; m++) begin
        logic [POS_W:0] xj;
        logic [POS_W:0] rad;
        xj = (POS_W + 1)'(x_o) + (POS_W + 1)'(j);
        rad = (POS_W + 1)'(filter_radius(m));
        ok_o[j][m] = (m < NUM_MAPS) && (xj >= rad) && (xj + rad < (POS_W + 1)'(beat_o.width))
            && ((POS_W + 1)'(beat_o.y) >= rad)
            && ((POS_W + 1)'(beat_o.y) + rad < (POS_W + 1)'(beat_o.rows))
            && (m < 4 || (!xj[0] && !beat_o.y[0]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp.valid <= 1'b0;
      resp.tok_valid <= 1'b0;
    end else begin
      resp.valid <= beat_o.valid && (beat_o.beat >= (POS_W + 1)'(FILL));
      resp.tok_valid <= beat_o.tok_valid;
    end
    resp.stream <= beat_o.stream;
    resp.tok_stream <= beat_o.stream;
    resp.y <= beat_o.y;
    resp.x <= x_o;
    resp.eol <= beat_o.last;
    resp.tok <= beat_o.tok;
    resp.ok <= ok_o;
    for (int j = 0; j < DET_LANES; j++) begin
      for (int m = 0; m < MAPS; m++) begin
        resp.resp[j][m] <= map_resp[m][j];
        resp.lap[j][m]  <= map_lap[m][j];
      end
    end
  end

endmodule
