// W channel of the record writer. Bursts are queued at their AW handshake and their beats
// are read from the engine's record RAM ahead of the W handshake into a four-entry output
// FIFO, which covers the two cycles of RAM latency so that beats can leave on every cycle.
// A match entry's beat comes from a small data FIFO instead, in the RAM read's place.
module bs_wr_wch
  import bs_pkg::*;
#(
    parameter  int NUM_ENGINES = 3,
    localparam int RAM_ADDR_W  = SLOT_W + BEAT_W
) (
    input logic clk,
    input logic rst_n,

    // Bursts, in AW order
    input logic                cmd_push,
    input logic [ENGINE_W-1:0] cmd_engine,
    input logic [  SLOT_W-1:0] cmd_slot,
    input logic [  BEAT_W-1:0] cmd_first,
    input logic [  BEAT_W-1:0] cmd_beats,
    input logic                cmd_rec_last,
    input logic                cmd_match_entry,
    input logic [STREAM_W-1:0] cmd_stream,
    input logic [ EPOCH_W-1:0] cmd_epoch,

    // Match entry data, in AW queue order
    input  logic                  entry_push,
    input  logic [AXI_DATA_W-1:0] entry_data,
    output logic                  entry_full,

    // Record RAM read ports
    output logic [NUM_ENGINES-1:0]                 rd_en,
    output logic [ RAM_ADDR_W-1:0]                 rd_addr,
    input  logic [NUM_ENGINES-1:0][AXI_DATA_W-1:0] rd_data,

    output logic                  wvalid,
    input  logic                  wready,
    output logic [AXI_DATA_W-1:0] wdata,
    output logic                  wlast,

    // Last beat of a record accepted
    output logic                release_valid,
    output logic [ENGINE_W-1:0] release_engine,
    output logic [  SLOT_W-1:0] release_slot,

    // Record beat accepted
    output logic                beat_valid,
    output logic [STREAM_W-1:0] beat_stream,
    output logic [ EPOCH_W-1:0] beat_epoch,
    output logic [  BEAT_W-1:0] beat_num,

    output logic empty
);

  localparam int CMD_DEPTH = 8;
  localparam int OUT_DEPTH = 4;
  localparam int RD_LAT = 2;
  localparam int ENTRY_DEPTH = 2;

  typedef struct packed {
    logic                match_entry;
    logic [STREAM_W-1:0] stream;
    logic [EPOCH_W-1:0]  epoch;
    logic [ENGINE_W-1:0] engine;
    logic [SLOT_W-1:0]   slot;
    logic [BEAT_W-1:0]   first;
    logic [BEAT_W-1:0]   beats;
    logic                rec_last;
  } cmd_t;

  typedef struct packed {
    logic                match_entry;
    logic [STREAM_W-1:0] stream;
    logic [EPOCH_W-1:0]  epoch;
    logic [BEAT_W-1:0]   beat;
    logic [ENGINE_W-1:0] engine;
    logic [SLOT_W-1:0]   slot;
    logic                last;
    logic                rec_last;
  } tag_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    tag_t                  tag;
  } beat_t;

  cmd_t               cmd_in;
  cmd_t               cmd;
  logic               cmd_empty;
  logic               cmd_pop;
  logic  [BEAT_W-1:0] beat_index;
  logic               rd_go;
  logic               rd_last;

  logic  [RD_LAT-1:0] tag_valid;
  tag_t               tag_pipe   [RD_LAT];

  beat_t              out_in;
  beat_t              out_head;
  logic               out_empty;
  logic               out_pop;
  logic  [       2:0] out_count;
  logic  [       2:0] in_flight;

  logic  [AXI_DATA_W-1:0] entry_head;
  logic                   entry_pop;

  // Burst queue
  assign cmd_in = '{
          match_entry: cmd_match_entry,
          stream: cmd_stream,
          epoch: cmd_epoch,
          engine: cmd_engine,
          slot: cmd_slot,
          first: cmd_first,
          beats: cmd_beats,
          rec_last: cmd_rec_last
      };

  // Unused status outputs of the FIFO are left open
  /* verilator lint_off PINCONNECTEMPTY */
  bs_wr_fifo #(
      .WIDTH($bits(cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cmd_push),
      .push_data(cmd_in),
      .pop      (cmd_pop),
      .head     (cmd),
      .empty    (cmd_empty),
      .full     (),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RAM reads, only while the output FIFO has room for every beat in flight
  assign in_flight = 3'(tag_valid[0]) + 3'(tag_valid[1]);
  assign rd_go = !cmd_empty && ((out_count + in_flight) < 3'(OUT_DEPTH));
  assign rd_last = (beat_index == cmd.beats - 1'b1);
  assign cmd_pop = rd_go && rd_last;
  assign rd_addr = {cmd.slot, cmd.first + beat_index};

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      rd_en[e] = rd_go && !cmd.match_entry && (32'(cmd.engine) == e);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index <= '0;
      tag_valid  <= '0;
    end else begin
      if (rd_go) begin
        beat_index <= rd_last ? '0 : beat_index + 1'b1;
      end
      tag_valid <= {tag_valid[0], rd_go};
    end
  end

  always_ff @(posedge clk) begin
    tag_pipe[0] <= '{
        match_entry: cmd.match_entry,
        stream: cmd.stream,
        epoch: cmd.epoch,
        beat: rd_addr[BEAT_W-1:0],
        engine: cmd.engine,
        slot: cmd.slot,
        last: rd_last,
        rec_last: cmd.rec_last
    };
    tag_pipe[1] <= tag_pipe[0];
  end

  // Match entry data, taken when the entry's place in the read pipeline comes out
  assign entry_pop = tag_valid[1] && tag_pipe[1].match_entry;

  // Unused status outputs of the FIFO are left open
  /* verilator lint_off PINCONNECTEMPTY */
  bs_wr_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(ENTRY_DEPTH)
  ) u_entry_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (entry_push),
      .push_data(entry_data),
      .pop      (entry_pop),
      .head     (entry_head),
      .empty    (),
      .full     (entry_full),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Output FIFO
  always_comb begin
    out_in = '{data: '0, tag: tag_pipe[1]};
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (32'(tag_pipe[1].engine) == e) begin
        out_in.data = rd_data[e];
      end
    end
    if (tag_pipe[1].match_entry) begin
      out_in.data = entry_head;
    end
  end
  assign out_pop = wvalid && wready;

  // Unused status outputs of the FIFO are left open
  /* verilator lint_off PINCONNECTEMPTY */
  bs_wr_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tag_valid[1]),
      .push_data(out_in),
      .pop      (out_pop),
      .head     (out_head),
      .empty    (out_empty),
      .full     (),
      .count    (out_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign wvalid = rst_n && !out_empty;
  assign wdata = out_head.data;
  assign wlast = !out_empty && out_head.tag.last;

  assign release_valid = out_pop && out_head.tag.last && out_head.tag.rec_last;
  assign release_engine = out_head.tag.engine;
  assign release_slot = out_head.tag.slot;

  assign beat_valid = out_pop && !out_head.tag.match_entry;
  assign beat_stream = out_head.tag.stream;
  assign beat_epoch = out_head.tag.epoch;
  assign beat_num = out_head.tag.beat;

  assign empty = cmd_empty && (tag_valid == '0) && out_empty;

endmodule
