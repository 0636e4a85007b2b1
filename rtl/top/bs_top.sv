// Balasore-SURF top level. Four camera streams run through their own integral units,
// share one detector and suppression stage, queue per stream and are dispatched by
// weight to a pool of engines, whose records the writer puts into per-stream rings.
module bs_top
  import bs_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int NUM_ENGINES = 3,
    parameter int MAX_WIDTH = 1280,
    parameter int MAX_HEIGHT = 800,
    parameter bit ORIENT_EN = 1'b1,
    parameter bit OCTAVE2_EN = 1'b1,
    parameter int DET_LANES = 2,
    parameter int QUEUE_DEPTH = 64,
    parameter int AXI_ADDR_W = 40,
    parameter int AXI_ID_W = 2,
    parameter int MATCH_PTS = 2560
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // AXI4-Stream camera inputs, one lane per stream
    input  logic [      NUM_STREAMS-1:0] s_axis_tvalid,
    output logic [      NUM_STREAMS-1:0] s_axis_tready,
    input  logic [NUM_STREAMS*PIX_W-1:0] s_axis_tdata,
    input  logic [      NUM_STREAMS-1:0] s_axis_tuser,
    input  logic [      NUM_STREAMS-1:0] s_axis_tlast,

    // AXI4 write manager
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,

    // Interrupts, one per stream
    output logic [NUM_STREAMS-1:0] irq
);

  localparam int NUM_STORES = NUM_STREAMS * NUM_SCALES;

  // Configuration and control
  bs_cfg_t [NUM_STREAMS-1:0][1:0]       cfg;
  logic    [NUM_STREAMS-1:0]            arm_pending;
  logic    [NUM_STREAMS-1:0]            epoch_switch;
  logic    [NUM_STREAMS-1:0][EPOCH_W-1:0] in_epoch;
  logic    [NUM_STREAMS-1:0][EPOCH_W-1:0] out_epoch;
  logic                                 halt;
  logic                                 sched_idle;
  logic                                 wr_idle;
  logic                                 match_idle;

  // Ring indices
  logic [NUM_STREAMS-1:0]                 cons_wr;
  logic [NUM_STREAMS-1:0][RING_IDX_W-1:0] cons_wr_idx;
  logic [NUM_STREAMS-1:0][EPOCH_W-1:0]    cons_wr_epoch;
  logic [NUM_STREAMS-1:0][RING_IDX_W-1:0] prod_idx;
  logic [NUM_STREAMS-1:0][RING_IDX_W-1:0] cons_idx;
  logic [NUM_STREAMS-1:0][EPOCH_W-1:0]    ring_epoch;

  // Events
  bs_iig_evt_t [NUM_STREAMS-1:0]              iig_evt;
  logic        [NUM_STREAMS-1:0]              det_overrun;
  bs_adm_evt_t [NUM_STREAMS-1:0]              adm_evt;
  logic        [NUM_STREAMS-1:0][RESP_W-1:0]  threshold;
  bs_resolve_t [NUM_STREAMS-1:0]              sched_resolve;
  bs_resolve_t [NUM_ENGINES-1:0]              eng_resolve;
  bs_resolve_t                                wr_resolve;
  logic        [NUM_STREAMS-1:0]              frame_done;
  logic        [NUM_STREAMS-1:0]              ring_full_evt;
  logic        [NUM_STREAMS-1:0]              ring_thresh;
  logic        [NUM_STREAMS-1:0]              out_error;
  logic        [NUM_ENGINES-1:0]              eng_busy;
  logic        [NUM_STREAMS-1:0][FTAG_W-1:0]  frame_done_tag;
  logic        [NUM_STREAMS-1:0]              match_busy;
  logic        [NUM_STREAMS-1:0]              match_not_stored;
  logic        [NUM_STREAMS-1:0]              match_done;

  // Unit interfaces
  bs_int_if int_if[NUM_STREAMS] ();
  bs_lb_if lb_if[NUM_STREAMS] ();
  bs_resp_if #(.LANES(DET_LANES)) resp_if ();
  bs_th_if th_if[NUM_STREAMS] ();
  bs_cand_if cand_if[NUM_STREAMS] ();
  bs_wm_if wm_if[NUM_STREAMS] ();
  bs_q_if q_if[NUM_STREAMS] ();
  bs_srd_if #(.DATA_W(SII_W)) sii_rd_if[NUM_STORES] ();
  bs_srd_if #(.DATA_W(2 * HAAR_W)) haar_rd_if[NUM_STORES] ();
  bs_claim_if claim_if ();
  bs_disp_if disp_if[NUM_ENGINES] ();
  bs_smp_if #(.DATA_W(SII_IW)) ori_lane_if[NUM_ENGINES] ();
  bs_smp_if #(.DATA_W(2 * HAARI_W)) desc_lane_if[NUM_ENGINES] ();
  bs_rec_if rec_if[NUM_ENGINES] ();
  bs_credit_if credit_if ();
  bs_mtap_if mtap_if ();
  bs_mentry_if mentry_if ();
  bs_mring_if mring_if ();

  // Register file
  bs_regs #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_ENGINES(NUM_ENGINES),
      .MAX_WIDTH  (MAX_WIDTH),
      .MAX_HEIGHT (MAX_HEIGHT),
      .ORIENT_EN  (ORIENT_EN),
      .OCTAVE2_EN (OCTAVE2_EN),
      .DET_LANES  (DET_LANES),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .MATCH_PTS  (MATCH_PTS)
  ) u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .cfg          (cfg),
      .arm_pending  (arm_pending),
      .epoch_switch (epoch_switch),
      .in_epoch     (in_epoch),
      .out_epoch    (out_epoch),
      .halt         (halt),
      .sched_idle   (sched_idle),
      .wr_idle      (wr_idle),
      .cons_wr      (cons_wr),
      .cons_wr_idx  (cons_wr_idx),
      .cons_wr_epoch(cons_wr_epoch),
      .prod_idx     (prod_idx),
      .cons_idx     (cons_idx),
      .ring_epoch   (ring_epoch),
      .iig_evt      (iig_evt),
      .det_overrun  (det_overrun),
      .adm_evt      (adm_evt),
      .threshold    (threshold),
      .sched_resolve(sched_resolve),
      .eng_resolve  (eng_resolve),
      .wr_resolve   (wr_resolve),
      .frame_done   (frame_done),
      .ring_full_evt(ring_full_evt),
      .ring_thresh  (ring_thresh),
      .out_error    (out_error),
      .eng_busy     (eng_busy),
      .mring        (mring_if),
      .match_idle   (match_idle),
      .match_not_stored(match_not_stored),
      .match_done   (match_done),
      .irq          (irq)
  );

  // Per-stream ingress, integral image and multi-scaled store
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_stream
    bs_iig #(
        .STREAM_ID (k),
        .MAX_WIDTH (MAX_WIDTH),
        .MAX_HEIGHT(MAX_HEIGHT)
    ) u_iig (
        .clk          (clk),
        .rst_n        (rst_n),
        .s_axis_tvalid(s_axis_tvalid[k]),
        .s_axis_tready(s_axis_tready[k]),
        .s_axis_tdata (s_axis_tdata[k*PIX_W+:PIX_W]),
        .s_axis_tuser (s_axis_tuser[k]),
        .s_axis_tlast (s_axis_tlast[k]),
        .cfg          (cfg[k]),
        .arm_pending  (arm_pending[k]),
        .epoch_switch (epoch_switch[k]),
        .epoch        (in_epoch[k]),
        .int_o        (int_if[k]),
        .lb           (lb_if[k]),
        .evt          (iig_evt[k])
    );

    bs_msr #(
        .MAX_WIDTH (MAX_WIDTH),
        .MAX_HEIGHT(MAX_HEIGHT),
        .OCTAVE2_EN(OCTAVE2_EN)
    ) u_msr (
        .clk    (clk),
        .rst_n  (rst_n),
        .cfg    (cfg[k]),
        .int_i  (int_if[k]),
        .wm     (wm_if[k]),
        .sii_rd (sii_rd_if[k*NUM_SCALES+:NUM_SCALES]),
        .haar_rd(haar_rd_if[k*NUM_SCALES+:NUM_SCALES])
    );

    bs_adm #(
        .STREAM_ID  (k),
        .MAX_WIDTH  (MAX_WIDTH),
        .MAX_HEIGHT (MAX_HEIGHT),
        .OCTAVE2_EN (OCTAVE2_EN),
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

  // Shared detector and suppression
  bs_det #(
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_WIDTH  (MAX_WIDTH),
      .MAX_HEIGHT (MAX_HEIGHT),
      .OCTAVE2_EN (OCTAVE2_EN),
      .DET_LANES  (DET_LANES)
  ) u_det (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .lb     (lb_if),
      .resp   (resp_if),
      .overrun(det_overrun)
  );

  bs_nms #(
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_WIDTH  (MAX_WIDTH),
      .MAX_HEIGHT (MAX_HEIGHT),
      .OCTAVE2_EN (OCTAVE2_EN),
      .DET_LANES  (DET_LANES)
  ) u_nms (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .resp (resp_if),
      .th   (th_if),
      .cand (cand_if)
  );

  // Dispatch
  bs_sched #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_ENGINES(NUM_ENGINES),
      .ORIENT_EN  (ORIENT_EN),
      .OCTAVE2_EN (OCTAVE2_EN)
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
      .resolve    (sched_resolve),
      .out_epoch  (out_epoch),
      .frame_done (frame_done),
      .frame_done_tag(frame_done_tag),
      .match_busy (match_busy),
      .idle       (sched_idle)
  );

  // Store crossbar and interpolators
  bs_sri #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_ENGINES(NUM_ENGINES),
      .OCTAVE2_EN (OCTAVE2_EN)
  ) u_sri (
      .clk     (clk),
      .rst_n   (rst_n),
      .claim   (claim_if),
      .ori_lane(ori_lane_if),
      .desc_lane(desc_lane_if),
      .sii_rd  (sii_rd_if),
      .haar_rd (haar_rd_if)
  );

  // Engine pool
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    bs_engine #(
        .ENGINE_ID(e),
        .ORIENT_EN(ORIENT_EN)
    ) u_engine (
        .clk      (clk),
        .rst_n    (rst_n),
        .disp     (disp_if[e]),
        .ori_lane (ori_lane_if[e]),
        .desc_lane(desc_lane_if[e]),
        .rec      (rec_if[e]),
        .resolve  (eng_resolve[e]),
        .busy     (eng_busy[e])
    );
  end

  // Record writer
  bs_wr #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_ENGINES(NUM_ENGINES),
      .AXI_ADDR_W (AXI_ADDR_W),
      .AXI_ID_W   (AXI_ID_W)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .out_epoch    (out_epoch),
      .halt         (halt),
      .idle         (wr_idle),
      .rec          (rec_if),
      .credit       (credit_if),
      .cons_wr      (cons_wr),
      .cons_wr_idx  (cons_wr_idx),
      .cons_wr_epoch(cons_wr_epoch),
      .prod_idx     (prod_idx),
      .cons_idx     (cons_idx),
      .ring_epoch   (ring_epoch),
      .resolve      (wr_resolve),
      .ring_full_evt(ring_full_evt),
      .ring_thresh  (ring_thresh),
      .out_error    (out_error),
      .frame_done   (frame_done),
      .frame_done_tag(frame_done_tag),
      .tap          (mtap_if),
      .mentry       (mentry_if),
      .mring        (mring_if),
      .awvalid      (m_axi_awvalid),
      .awready      (m_axi_awready),
      .awid         (m_axi_awid),
      .awaddr       (m_axi_awaddr),
      .awlen        (m_axi_awlen),
      .awsize       (m_axi_awsize),
      .awburst      (m_axi_awburst),
      .awlock       (m_axi_awlock),
      .awcache      (m_axi_awcache),
      .awprot       (m_axi_awprot),
      .awqos        (m_axi_awqos),
      .wvalid       (m_axi_wvalid),
      .wready       (m_axi_wready),
      .wdata        (m_axi_wdata),
      .wstrb        (m_axi_wstrb),
      .wlast        (m_axi_wlast),
      .bvalid       (m_axi_bvalid),
      .bready       (m_axi_bready),
      .bid          (m_axi_bid),
      .bresp        (m_axi_bresp)
  );

  // Previous-frame matching
  bs_match #(
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_WIDTH  (MAX_WIDTH),
      .MAX_HEIGHT (MAX_HEIGHT),
      .MATCH_PTS  (MATCH_PTS)
  ) u_match (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .out_epoch  (out_epoch),
      .halt       (halt),
      .idle       (match_idle),
      .tap        (mtap_if),
      .entry      (mentry_if),
      .match_busy (match_busy),
      .not_stored (match_not_stored),
      .match_done (match_done)
  );

endmodule
