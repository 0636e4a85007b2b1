// bs_match of the layout build (2 streams, 320 by 800 pixels, 256 keypoints a region) with
// its interface ports flattened under the names the netlist gives them
module bs_match_flat
  import bs_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  bs_cfg_t [            1:0][          1:0] cfg,
    input  logic    [            1:0][  EPOCH_W-1:0] out_epoch,
    input  logic                                     halt,
    output logic                                     idle,
    input  logic    [MAX_STREAMS-1:0]                \tap.issue ,
    output logic    [MAX_STREAMS-1:0]                \tap.room ,
    input  logic                                     \tap.beat_valid ,
    input  logic    [   STREAM_W-1:0]                \tap.beat_stream ,
    input  logic    [    EPOCH_W-1:0]                \tap.beat_epoch ,
    input  logic    [     BEAT_W-1:0]                \tap.beat ,
    input  logic    [ AXI_DATA_W-1:0]                \tap.beat_data ,
    input  logic    [MAX_STREAMS-1:0]                \tap.commit ,
    input  logic    [MAX_STREAMS*RING_IDX_W-1:0]     \tap.commit_idx ,
    input  logic    [MAX_STREAMS-1:0]                \tap.discard ,
    input  logic    [MAX_STREAMS-1:0]                \tap.done ,
    input  logic    [MAX_STREAMS*FTAG_W-1:0]         \tap.done_tag ,
    output logic                                     \entry.valid ,
    output logic    [   STREAM_W-1:0]                \entry.stream ,
    output logic    [ AXI_DATA_W-1:0]                \entry.entry ,
    input  logic                                     \entry.ready ,
    input  logic    [MAX_STREAMS-1:0]                \entry.ended ,
    output logic    [            1:0]                match_busy,
    output logic    [            1:0]                not_stored,
    output logic    [            1:0]                match_done
);

  bs_mtap_if tap ();
  bs_mentry_if entry ();

  assign tap.issue = \tap.issue ;
  assign \tap.room = tap.room;
  assign tap.beat_valid = \tap.beat_valid ;
  assign tap.beat_stream = \tap.beat_stream ;
  assign tap.beat_epoch = \tap.beat_epoch ;
  assign tap.beat = \tap.beat ;
  assign tap.beat_data = \tap.beat_data ;
  assign tap.commit = \tap.commit ;
  assign tap.commit_idx = \tap.commit_idx ;
  assign tap.discard = \tap.discard ;
  assign tap.done = \tap.done ;
  assign tap.done_tag = \tap.done_tag ;
  assign \entry.valid = entry.valid;
  assign \entry.stream = entry.stream;
  assign \entry.entry = entry.entry;
  assign entry.ready = \entry.ready ;
  assign entry.ended = \entry.ended ;

  bs_match #(
      .NUM_STREAMS(2),
      .MAX_WIDTH  (320),
      .MAX_HEIGHT (800),
      .MATCH_PTS  (256)
  ) u_match (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .out_epoch (out_epoch),
      .halt      (halt),
      .idle      (idle),
      .tap       (tap),
      .entry     (entry),
      .match_busy(match_busy),
      .not_stored(not_stored),
      .match_done(match_done)
  );

endmodule
