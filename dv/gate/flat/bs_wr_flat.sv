// bs_wr of the layout build (2 streams, 1 engine) with its interface ports flattened under
// the names the netlist gives them
module bs_wr_flat
  import bs_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  bs_cfg_t     [      1:0][                 1:0] cfg,
    input  logic        [      1:0][         EPOCH_W-1:0] out_epoch,
    input  logic                                          halt,
    output logic                                          idle,
    input  logic                                          \rec[0].valid ,
    input  logic        [           BEAT_W-1:0]           \rec[0].beat ,
    input  logic        [       AXI_DATA_W-1:0]           \rec[0].data ,
    input  logic        [         STREAM_W-1:0]           \rec[0].stream ,
    input  logic        [           FTAG_W-1:0]           \rec[0].frame ,
    input  logic        [          EPOCH_W-1:0]           \rec[0].epoch ,
    input  logic        [           SLOT_W-1:0]           \rec[0].slot ,
    output logic        [      MAX_ENGINES-1:0]           \credit.release_valid ,
    output logic        [MAX_ENGINES*SLOT_W-1:0]          \credit.release_slot ,
    output logic        [MAX_STREAMS*(RING_IDX_W+1)-1:0]  \credit.ring_fill ,
    output logic        [      MAX_STREAMS-1:0]           \credit.out_halted ,
    input  logic        [      1:0]                       cons_wr,
    input  logic        [      1:0][      RING_IDX_W-1:0] cons_wr_idx,
    input  logic        [      1:0][         EPOCH_W-1:0] cons_wr_epoch,
    output logic        [      1:0][      RING_IDX_W-1:0] prod_idx,
    output logic        [      1:0][      RING_IDX_W-1:0] cons_idx,
    output logic        [      1:0][         EPOCH_W-1:0] ring_epoch,
    output bs_resolve_t                                   resolve,
    output logic        [      1:0]                       ring_full_evt,
    output logic        [      1:0]                       ring_thresh,
    output logic        [      1:0]                       out_error,
    input  logic        [      1:0]                       frame_done,
    input  logic        [      1:0][          FTAG_W-1:0] frame_done_tag,
    input  logic        [      MAX_STREAMS-1:0]           \tap.room ,
    output logic        [      MAX_STREAMS-1:0]           \tap.issue ,
    output logic                                          \tap.beat_valid ,
    output logic        [         STREAM_W-1:0]           \tap.beat_stream ,
    output logic        [          EPOCH_W-1:0]           \tap.beat_epoch ,
    output logic        [           BEAT_W-1:0]           \tap.beat ,
    output logic        [       AXI_DATA_W-1:0]           \tap.beat_data ,
    output logic        [      MAX_STREAMS-1:0]           \tap.commit ,
    output logic        [MAX_STREAMS*RING_IDX_W-1:0]      \tap.commit_idx ,
    output logic        [      MAX_STREAMS-1:0]           \tap.discard ,
    output logic        [      MAX_STREAMS-1:0]           \tap.done ,
    output logic        [MAX_STREAMS*FTAG_W-1:0]          \tap.done_tag ,
    input  logic                                          \mentry.valid ,
    output logic                                          \mentry.ready ,
    input  logic        [         STREAM_W-1:0]           \mentry.stream ,
    input  logic        [       AXI_DATA_W-1:0]           \mentry.entry ,
    output logic        [      MAX_STREAMS-1:0]           \mentry.ended ,
    input  logic        [      MAX_STREAMS-1:0]           \mring.cons_wr ,
    input  logic        [MAX_STREAMS*RING_IDX_W-1:0]      \mring.cons_wr_idx ,
    input  logic        [MAX_STREAMS*EPOCH_W-1:0]         \mring.cons_wr_epoch ,
    output logic        [MAX_STREAMS*RING_IDX_W-1:0]      \mring.prod_idx ,
    output logic        [MAX_STREAMS*RING_IDX_W-1:0]      \mring.cons_idx ,
    output logic        [MAX_STREAMS*EPOCH_W-1:0]         \mring.ring_epoch ,
    output logic        [MAX_STREAMS*(RING_IDX_W+1)-1:0]  \mring.fill ,
    output logic        [      MAX_STREAMS-1:0]           \mring.full ,
    output logic        [      MAX_STREAMS-1:0]           \mring.written ,
    output logic        [      MAX_STREAMS-1:0]           \mring.found ,
    output logic        [      MAX_STREAMS-1:0]           \mring.drop_full ,
    output logic        [      MAX_STREAMS-1:0]           \mring.drop_window ,
    output logic        [      MAX_STREAMS-1:0]           \mring.drop_bus ,
    output logic                                          awvalid,
    input  logic                                          awready,
    output logic        [      1:0]                       awid,
    output logic        [     39:0]                       awaddr,
    output logic        [      7:0]                       awlen,
    output logic        [      2:0]                       awsize,
    output logic        [      1:0]                       awburst,
    output logic                                          awlock,
    output logic        [      3:0]                       awcache,
    output logic        [      2:0]                       awprot,
    output logic        [      3:0]                       awqos,
    output logic                                          wvalid,
    input  logic                                          wready,
    output logic        [AXI_DATA_W-1:0]                  wdata,
    output logic        [AXI_STRB_W-1:0]                  wstrb,
    output logic                                          wlast,
    input  logic                                          bvalid,
    output logic                                          bready,
    input  logic        [      1:0]                       bid,
    input  logic        [      1:0]                       bresp
);

  bs_rec_if rec[1] ();
  bs_credit_if credit ();
  bs_mtap_if tap ();
  bs_mentry_if mentry ();
  bs_mring_if mring ();

  assign rec[0].valid = \rec[0].valid ;
  assign rec[0].beat = \rec[0].beat ;
  assign rec[0].data = \rec[0].data ;
  assign rec[0].stream = \rec[0].stream ;
  assign rec[0].frame = \rec[0].frame ;
  assign rec[0].epoch = \rec[0].epoch ;
  assign rec[0].slot = \rec[0].slot ;
  assign \credit.release_valid = credit.release_valid;
  assign \credit.release_slot = credit.release_slot;
  assign \credit.ring_fill = credit.ring_fill;
  assign \credit.out_halted = credit.out_halted;
  assign tap.room = \tap.room ;
  assign \tap.issue = tap.issue;
  assign \tap.beat_valid = tap.beat_valid;
  assign \tap.beat_stream = tap.beat_stream;
  assign \tap.beat_epoch = tap.beat_epoch;
  assign \tap.beat = tap.beat;
  assign \tap.beat_data = tap.beat_data;
  assign \tap.commit = tap.commit;
  assign \tap.commit_idx = tap.commit_idx;
  assign \tap.discard = tap.discard;
  assign \tap.done = tap.done;
  assign \tap.done_tag = tap.done_tag;
  assign mentry.valid = \mentry.valid ;
  assign \mentry.ready = mentry.ready;
  assign mentry.stream = \mentry.stream ;
  assign mentry.entry = \mentry.entry ;
  assign \mentry.ended = mentry.ended;
  assign mring.cons_wr = \mring.cons_wr ;
  assign mring.cons_wr_idx = \mring.cons_wr_idx ;
  assign mring.cons_wr_epoch = \mring.cons_wr_epoch ;
  assign \mring.prod_idx = mring.prod_idx;
  assign \mring.cons_idx = mring.cons_idx;
  assign \mring.ring_epoch = mring.ring_epoch;
  assign \mring.fill = mring.fill;
  assign \mring.full = mring.full;
  assign \mring.written = mring.written;
  assign \mring.found = mring.found;
  assign \mring.drop_full = mring.drop_full;
  assign \mring.drop_window = mring.drop_window;
  assign \mring.drop_bus = mring.drop_bus;

  bs_wr #(
      .NUM_STREAMS(2),
      .NUM_ENGINES(1)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .out_epoch    (out_epoch),
      .halt         (halt),
      .idle         (idle),
      .rec          (rec),
      .credit       (credit),
      .cons_wr      (cons_wr),
      .cons_wr_idx  (cons_wr_idx),
      .cons_wr_epoch(cons_wr_epoch),
      .prod_idx     (prod_idx),
      .cons_idx     (cons_idx),
      .ring_epoch   (ring_epoch),
      .resolve      (resolve),
      .ring_full_evt(ring_full_evt),
      .ring_thresh  (ring_thresh),
      .out_error    (out_error),
      .frame_done   (frame_done),
      .frame_done_tag(frame_done_tag),
      .tap          (tap),
      .mentry       (mentry),
      .mring        (mring),
      .awvalid      (awvalid),
      .awready      (awready),
      .awid         (awid),
      .awaddr       (awaddr),
      .awlen        (awlen),
      .awsize       (awsize),
      .awburst      (awburst),
      .awlock       (awlock),
      .awcache      (awcache),
      .awprot       (awprot),
      .awqos        (awqos),
      .wvalid       (wvalid),
      .wready       (wready),
      .wdata        (wdata),
      .wstrb        (wstrb),
      .wlast        (wlast),
      .bvalid       (bvalid),
      .bready       (bready),
      .bid          (bid),
      .bresp        (bresp)
  );

endmodule
