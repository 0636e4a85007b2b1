// Unit testbench of bs_adm and bs_sched. A store watermark model, abstract engines and a
// writer stub surround the units; expected admission, rows, threshold, drops and frame done
// come from reference checks written from the admission and dispatch specification.
module tb_sched;
  import bs_pkg::*;
  import bs_sched_pkg::*;

  parameter int NUM_STREAMS = 4;
  parameter int NUM_ENGINES = 3;
  parameter int QUEUE_DEPTH = 16;
  parameter bit ORIENT_EN = 1'b1;

  localparam int NUM_TAGS = 1 << FTAG_W;
  localparam int LAG_LINES = 12;
  localparam int NORM_CYCLES = 90;

  typedef enum int {
    SC_BASIC,
    SC_DEADLINE,
    SC_RINGFULL,
    SC_SHARE,
    SC_FLOOD,
    SC_FRAMETOP,
    SC_STALE,
    SC_EPOCH,
    SC_CAPS,
    SC_RESET
  } scenario_e;

  // Items on a candidate port
  typedef struct {
    bit       is_tok;
    bs_tok_t  tok;
    bs_cand_t cand;
  } item_t;

  typedef struct {
    int unsigned         id;
    int                  stream;
    int                  scale;
    int                  frame;
    int                  epoch;
    logic [ROWSEQ_W-1:0] rows[4];
    longint              tl_best;
    longint              tl_worst;
    longint              tl_need;
  } expect_t;

  typedef struct {
    int e;
    int slot;
    int stream;
    int frame;
    int epoch;
    longint ready_at;
  } record_t;

  // Clock and reset
  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic   rst_n;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  scenario_e scenario;
  int unsigned seed;
  int run_cycles;
  int errors = 0;

  bs_cfg_t [NUM_STREAMS-1:0][1:0] cfg;
  logic halt;

  // Interfaces
  bs_cand_if cand_if[NUM_STREAMS] ();
  bs_th_if th_if[NUM_STREAMS] ();
  bs_wm_if wm_if[NUM_STREAMS] ();
  bs_q_if q_if[NUM_STREAMS] ();
  bs_disp_if disp_if[NUM_ENGINES] ();
  bs_credit_if credit_if ();
  bs_claim_if claim_if ();

  bs_adm_evt_t [NUM_STREAMS-1:0] adm_evt;
  logic [NUM_STREAMS-1:0][RESP_W-1:0] threshold;
  bs_resolve_t [NUM_ENGINES-1:0] eng_resolve;
  bs_resolve_t wr_resolve;
  bs_resolve_t [NUM_STREAMS-1:0] resolve;
  logic [NUM_STREAMS-1:0][EPOCH_W-1:0] out_epoch;
  logic [NUM_STREAMS-1:0] frame_done;
  logic idle;

  // Testbench-side copies of interface signals
  logic [NUM_STREAMS-1:0] cand_valid;
  bs_cand_t [NUM_STREAMS-1:0] cand_data;
  logic [NUM_STREAMS-1:0] tok_valid;
  bs_tok_t [NUM_STREAMS-1:0] tok_data;

  logic [NUM_STREAMS-1:0][NUM_SCALES-1:0] wm_sii_any, wm_haar_any;
  logic [NUM_STREAMS-1:0][NUM_SCALES-1:0][ROWSEQ_W-1:0] wm_sii_newest, wm_haar_newest;
  logic [NUM_STREAMS-1:0][NUM_SCALES-1:0][LINE_PERIOD_W+2:0] wm_haar_age;
  logic [NUM_STREAMS-1:0][NUM_SCALES-1:0][NUM_TAGS-1:0] wm_fbase_valid, wm_closed;
  logic [NUM_STREAMS-1:0][NUM_SCALES-1:0][NUM_TAGS-1:0][ROWSEQ_W-1:0] wm_fbase, wm_last;

  logic [NUM_STREAMS-1:0][NUM_SCALES-1:0] head_valid, pop;
  bs_point_t [NUM_STREAMS-1:0][NUM_SCALES-1:0] head;
  logic [NUM_STREAMS-1:0] q_admit, q_eof, q_sof;
  logic [NUM_STREAMS-1:0][FTAG_W-1:0] q_admit_frame, q_eof_frame, q_sof_frame;
  logic [NUM_STREAMS-1:0][EPOCH_W-1:0] q_admit_epoch, q_sof_epoch;
  logic [NUM_STREAMS-1:0][RESP_W-1:0] th_value;

  logic [NUM_ENGINES-1:0] disp_valid, eng_ready, haar_done, sii_done, abort_valid;
  bs_point_t [NUM_ENGINES-1:0] disp_point;
  logic [NUM_ENGINES-1:0] disp_upright;
  logic [NUM_ENGINES-1:0][SLOT_W-1:0] disp_slot, abort_slot;
  logic [NUM_ENGINES-1:0][STREAM_W-1:0] haar_stream;
  logic [NUM_ENGINES-1:0][SCALE_W-1:0] haar_scale;
  logic [MAX_ENGINES-1:0] release_valid;
  logic [MAX_ENGINES-1:0][SLOT_W-1:0] release_slot;
  logic [MAX_STREAMS-1:0][RING_IDX_W:0] ring_fill;

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_stream_if
    assign cand_if[k].valid = cand_valid[k];
    assign cand_if[k].cand = cand_data[k];
    assign cand_if[k].tok_valid = tok_valid[k];
    assign cand_if[k].tok = tok_data[k];
    assign wm_if[k].sii_any = wm_sii_any[k];
    assign wm_if[k].sii_newest = wm_sii_newest[k];
    assign wm_if[k].sii_oldest = '0;
    assign wm_if[k].haar_any = wm_haar_any[k];
    assign wm_if[k].haar_newest = wm_haar_newest[k];
    assign wm_if[k].haar_oldest = '0;
    assign wm_if[k].haar_age = wm_haar_age[k];
    assign wm_if[k].fbase_valid = wm_fbase_valid[k];
    assign wm_if[k].fbase = wm_fbase[k];
    assign wm_if[k].closed = wm_closed[k];
    assign wm_if[k].last_seq = wm_last[k];
    assign head_valid[k] = q_if[k].head_valid;
    for (genvar s = 0; s < NUM_SCALES; s++) begin : g_head
      assign head[k][s] = q_if[k].head[s];
    end
    assign pop[k] = q_if[k].pop;
    assign q_admit[k] = q_if[k].admit;
    assign q_admit_frame[k] = q_if[k].admit_frame;
    assign q_admit_epoch[k] = q_if[k].admit_epoch;
    assign q_eof[k] = q_if[k].eof;
    assign q_eof_frame[k] = q_if[k].eof_frame;
    assign q_sof[k] = q_if[k].sof;
    assign q_sof_frame[k] = q_if[k].sof_frame;
    assign q_sof_epoch[k] = q_if[k].sof_epoch;
    assign th_value[k] = th_if[k].threshold;

    bs_adm #(
        .STREAM_ID  (k),
        .QUEUE_DEPTH(QUEUE_DEPTH)
    ) u_adm (
        .clk      (clk),
        .rst_n    (rst_n),
        .cfg      (cfg[k]),
        .cand     (cand_if[k]),
        .th       (th_if[k]),
        .wm       (wm_if[k]),
        .q        (q_if[k]),
        .evt      (adm_evt[k]),
        .threshold(threshold[k])
    );
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine_if
    assign disp_valid[e] = disp_if[e].valid;
    assign disp_point[e] = disp_if[e].point;
    assign disp_upright[e] = disp_if[e].upright;
    assign disp_slot[e] = disp_if[e].slot;
    assign disp_if[e].ready = eng_ready[e];
    assign disp_if[e].sii_done = sii_done[e];
    assign disp_if[e].sii_stream = haar_stream[e];
    assign disp_if[e].sii_scale = haar_scale[e];
    assign disp_if[e].haar_done = haar_done[e];
    assign disp_if[e].haar_stream = haar_stream[e];
    assign disp_if[e].haar_scale = haar_scale[e];
    assign disp_if[e].busy = !eng_ready[e];
    assign disp_if[e].abort_valid = abort_valid[e];
    assign disp_if[e].abort_slot = abort_slot[e];
  end

  assign credit_if.release_valid = release_valid;
  assign credit_if.release_slot = release_slot;
  assign credit_if.ring_fill = ring_fill;
  assign credit_if.out_halted = '0;

  bs_sched #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_ENGINES(NUM_ENGINES),
      .ORIENT_EN  (ORIENT_EN)
  ) u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .halt       (halt),
      .q          (q_if),
      .wm         (wm_if),
      .disp       (disp_if),
      .credit     (credit_if),
      .claim      (claim_if),
      .eng_resolve(eng_resolve),
      .wr_resolve (wr_resolve),
      .resolve    (resolve),
      .out_epoch  (out_epoch),
      .frame_done (frame_done),
      .frame_done_tag(),
      .match_busy('0),
      .idle       (idle)
  );

  `include "tb_sched_model.svh"
  `include "tb_sched_check.svh"

endmodule
