// Records complete in the writer's buffer and the matcher's pending-place handshake

// Beat 8 of each record an engine writes into its slot
module bs_tb_rec_probe (
    input logic valid,
    input logic [3:0] beat,
    input logic [bs_pkg::SLOT_W-1:0] slot,
    input logic [bs_pkg::STREAM_W-1:0] stream
);
  int engine = -1;

  initial begin
    engine = bs_tb_pkg::probe_index($sformatf("%m"), "rec_if");
    bs_tb_pkg::probe_found($sformatf("%m"), engine);
  end

  always @(posedge tb_top.clk) begin
    if (engine >= 0 && bs_tb_pkg::tap_watch != null && tb_top.sys_if.rst_n === 1'b1 &&
        valid === 1'b1 && beat === 4'd8)
      bs_tb_pkg::tap_watch.on_complete(engine, int'(slot), int'(stream));
  end
endmodule

// Issue pulses, last record beats and room of the writer's tap to the matcher. The waits
// are counted at the falling edge, after the record and credit probes have sampled.
module bs_tb_tap_probe (
    input logic [bs_pkg::MAX_STREAMS-1:0] issue,
    input logic [bs_pkg::MAX_STREAMS-1:0] room,
    input logic beat_valid,
    input logic [bs_pkg::STREAM_W-1:0] beat_stream,
    input logic [3:0] beat
);
  bit top_level;

  initial begin
    top_level = $sformatf("%m") == "tb_top.u_dut.mtap_if.u_tap_probe";
    bs_tb_pkg::probe_found($sformatf("%m"), top_level ? 0 : -1);
  end

  always @(posedge tb_top.clk) begin
    if (top_level && bs_tb_pkg::tap_watch != null) begin
      if (tb_top.sys_if.rst_n !== 1'b1) bs_tb_pkg::tap_watch.reset();
      else
        bs_tb_pkg::tap_watch.on_tap(issue, room, beat_valid === 1'b1 && beat === 4'd8,
                                    int'(beat_stream));
    end
  end

  always @(negedge tb_top.clk) begin
    if (top_level && bs_tb_pkg::tap_watch != null && tb_top.sys_if.rst_n === 1'b1)
      bs_tb_pkg::tap_watch.step(tb_top.sys_if.cycle);
  end
endmodule

bind bs_rec_if bs_tb_rec_probe u_rec_probe (
    .valid(valid),
    .beat(beat),
    .slot(slot),
    .stream(stream)
);

bind bs_mtap_if bs_tb_tap_probe u_tap_probe (
    .issue(issue),
    .room(room),
    .beat_valid(beat_valid),
    .beat_stream(beat_stream),
    .beat(beat)
);
