// bs_regs of the layout build (2 streams, 1 engine), or of the full-size build without
// BS_GATE_LAYOUT, with its interface port flattened under the names the netlist gives it
module bs_regs_flat
  import bs_pkg::*;
#(
`ifdef BS_GATE_LAYOUT
    localparam int NUM_STREAMS = 2,
    localparam int NUM_ENGINES = 1
`else
    localparam int NUM_STREAMS = 4,
    localparam int NUM_ENGINES = 3
`endif
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         psel,
    input  logic                                                         penable,
    input  logic                                                         pwrite,
    input  logic        [                APB_ADDR_W-1:0]                 paddr,
    input  logic        [                APB_DATA_W-1:0]                 pwdata,
    input  logic        [                           3:0]                 pstrb,
    input  logic        [                           2:0]                 pprot,
    output logic        [                APB_DATA_W-1:0]                 prdata,
    output logic                                                         pready,
    output logic                                                         pslverr,
    output bs_cfg_t     [               NUM_STREAMS-1:0][           1:0] cfg,
    output logic        [               NUM_STREAMS-1:0]                 arm_pending,
    input  logic        [               NUM_STREAMS-1:0]                 epoch_switch,
    input  logic        [               NUM_STREAMS-1:0][   EPOCH_W-1:0] in_epoch,
    input  logic        [               NUM_STREAMS-1:0][   EPOCH_W-1:0] out_epoch,
    output logic                                                         halt,
    input  logic                                                         sched_idle,
    input  logic                                                         wr_idle,
    output logic        [               NUM_STREAMS-1:0]                 cons_wr,
    output logic        [               NUM_STREAMS-1:0][RING_IDX_W-1:0] cons_wr_idx,
    output logic        [               NUM_STREAMS-1:0][   EPOCH_W-1:0] cons_wr_epoch,
    input  logic        [               NUM_STREAMS-1:0][RING_IDX_W-1:0] prod_idx,
    input  logic        [               NUM_STREAMS-1:0][RING_IDX_W-1:0] cons_idx,
    input  logic        [               NUM_STREAMS-1:0][   EPOCH_W-1:0] ring_epoch,
    input  bs_iig_evt_t [               NUM_STREAMS-1:0]                 iig_evt,
    input  logic        [               NUM_STREAMS-1:0]                 det_overrun,
    input  bs_adm_evt_t [               NUM_STREAMS-1:0]                 adm_evt,
    input  logic        [               NUM_STREAMS-1:0][    RESP_W-1:0] threshold,
    input  bs_resolve_t [               NUM_STREAMS-1:0]                 sched_resolve,
    input  bs_resolve_t [               NUM_ENGINES-1:0]                 eng_resolve,
    input  bs_resolve_t                                                  wr_resolve,
    input  logic        [               NUM_STREAMS-1:0]                 frame_done,
    input  logic        [               NUM_STREAMS-1:0]                 ring_full_evt,
    input  logic        [               NUM_STREAMS-1:0]                 ring_thresh,
    input  logic        [               NUM_STREAMS-1:0]                 out_error,
    input  logic        [               NUM_ENGINES-1:0]                 eng_busy,
    output logic        [               NUM_STREAMS-1:0]                 irq,
    output logic        [               MAX_STREAMS-1:0]                 \mring.cons_wr ,
    output logic        [    MAX_STREAMS*RING_IDX_W-1:0]                 \mring.cons_wr_idx ,
    output logic        [       MAX_STREAMS*EPOCH_W-1:0]                 \mring.cons_wr_epoch ,
    input  logic        [    MAX_STREAMS*RING_IDX_W-1:0]                 \mring.prod_idx ,
    input  logic        [    MAX_STREAMS*RING_IDX_W-1:0]                 \mring.cons_idx ,
    input  logic        [       MAX_STREAMS*EPOCH_W-1:0]                 \mring.ring_epoch ,
    input  logic        [MAX_STREAMS*(RING_IDX_W+1)-1:0]                 \mring.fill ,
    input  logic        [               MAX_STREAMS-1:0]                 \mring.full ,
    input  logic        [               MAX_STREAMS-1:0]                 \mring.written ,
    input  logic        [               MAX_STREAMS-1:0]                 \mring.found ,
    input  logic        [               MAX_STREAMS-1:0]                 \mring.drop_full ,
    input  logic        [               MAX_STREAMS-1:0]                 \mring.drop_window ,
    input  logic        [               MAX_STREAMS-1:0]                 \mring.drop_bus ,
    input  logic                                                         match_idle,
    input  logic        [               NUM_STREAMS-1:0]                 match_not_stored,
    input  logic        [               NUM_STREAMS-1:0]                 match_done
);

  bs_mring_if mring ();

  assign \mring.cons_wr = mring.cons_wr;
  assign \mring.cons_wr_idx = mring.cons_wr_idx;
  assign \mring.cons_wr_epoch = mring.cons_wr_epoch;
  assign mring.prod_idx = \mring.prod_idx ;
  assign mring.cons_idx = \mring.cons_idx ;
  assign mring.ring_epoch = \mring.ring_epoch ;
  assign mring.fill = \mring.fill ;
  assign mring.full = \mring.full ;
  assign mring.written = \mring.written ;
  assign mring.found = \mring.found ;
  assign mring.drop_full = \mring.drop_full ;
  assign mring.drop_window = \mring.drop_window ;
  assign mring.drop_bus = \mring.drop_bus ;

  bs_regs #(
`ifdef BS_GATE_LAYOUT
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_ENGINES(NUM_ENGINES),
      .MAX_WIDTH  (320),
      .DET_LANES  (1),
`endif
      .QUEUE_DEPTH(64)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .cfg             (cfg),
      .arm_pending     (arm_pending),
      .epoch_switch    (epoch_switch),
      .in_epoch        (in_epoch),
      .out_epoch       (out_epoch),
      .halt            (halt),
      .sched_idle      (sched_idle),
      .wr_idle         (wr_idle),
      .cons_wr         (cons_wr),
      .cons_wr_idx     (cons_wr_idx),
      .cons_wr_epoch   (cons_wr_epoch),
      .prod_idx        (prod_idx),
      .cons_idx        (cons_idx),
      .ring_epoch      (ring_epoch),
      .iig_evt         (iig_evt),
      .det_overrun     (det_overrun),
      .adm_evt         (adm_evt),
      .threshold       (threshold),
      .sched_resolve   (sched_resolve),
      .eng_resolve     (eng_resolve),
      .wr_resolve      (wr_resolve),
      .frame_done      (frame_done),
      .ring_full_evt   (ring_full_evt),
      .ring_thresh     (ring_thresh),
      .out_error       (out_error),
      .eng_busy        (eng_busy),
      .irq             (irq),
      .mring           (mring),
      .match_idle      (match_idle),
      .match_not_stored(match_not_stored),
      .match_done      (match_done)
  );

endmodule
