// Directed test of the synthesized record writer in Icarus, full size or layout build.
// The netlist starts from X, and every control output must be known once reset ends.
`timescale 1ns / 1ps
module tb_wr_gate;
  import bs_pkg::*;

`ifdef BS_GATE_LAYOUT
  localparam int NUM_STREAMS = 2;
  localparam int NUM_ENGINES = 1;
`else
  localparam int NUM_STREAMS = 4;
  localparam int NUM_ENGINES = 3;
`endif
  localparam int LAST_ENGINE = NUM_ENGINES - 1;
  localparam int STREAM = 1;
  localparam logic [39:0] RING_BASE = 40'h84_0000_0F80;
  localparam int RING_RECORDS = 100;

  logic                                             clk = 1'b0;
  logic                                             rst_n;
  bs_cfg_t    [NUM_STREAMS-1:0][               1:0] cfg;
  logic       [NUM_STREAMS-1:0][       EPOCH_W-1:0] out_epoch;
  logic                                             halt;
  logic                                             idle;
  logic       [NUM_ENGINES-1:0]                     rec_valid;
  logic       [NUM_ENGINES-1:0][        BEAT_W-1:0] rec_beat;
  logic       [NUM_ENGINES-1:0][    AXI_DATA_W-1:0] rec_data;
  logic       [NUM_ENGINES-1:0][      STREAM_W-1:0] rec_stream;
  logic       [NUM_ENGINES-1:0][        FTAG_W-1:0] rec_frame;
  logic       [NUM_ENGINES-1:0][       EPOCH_W-1:0] rec_epoch;
  logic       [NUM_ENGINES-1:0][        SLOT_W-1:0] rec_slot;
  logic       [MAX_ENGINES-1:0]                     release_valid;
  logic       [MAX_ENGINES-1:0][        SLOT_W-1:0] release_slot;
  logic       [MAX_STREAMS-1:0][      RING_IDX_W:0] ring_fill;
  logic       [MAX_STREAMS-1:0]                     out_halted;
  logic       [NUM_STREAMS-1:0]                     cons_wr;
  logic       [NUM_STREAMS-1:0][    RING_IDX_W-1:0] cons_wr_idx;
  logic       [NUM_STREAMS-1:0][       EPOCH_W-1:0] cons_wr_epoch;
  logic       [NUM_STREAMS-1:0][    RING_IDX_W-1:0] prod_idx;
  logic       [NUM_STREAMS-1:0][    RING_IDX_W-1:0] cons_idx;
  logic       [NUM_STREAMS-1:0][       EPOCH_W-1:0] ring_epoch;
  bs_resolve_t                                      resolve;
  logic       [NUM_STREAMS-1:0]                     ring_full_evt;
  logic       [NUM_STREAMS-1:0]                     ring_thresh;
  logic       [NUM_STREAMS-1:0]                     out_error;
  logic                                             awvalid;
  logic                                             awready;
  logic       [               1:0]                  awid;
  logic       [              39:0]                  awaddr;
  logic       [               7:0]                  awlen;
  logic       [               2:0]                  awsize;
  logic       [               1:0]                  awburst;
  logic                                             awlock;
  logic       [               3:0]                  awcache;
  logic       [               2:0]                  awprot;
  logic       [               3:0]                  awqos;
  logic                                             wvalid;
  logic                                             wready;
  logic       [             127:0]                  wdata;
  logic       [              15:0]                  wstrb;
  logic                                             wlast;
  logic                                             bvalid;
  logic                                             bready;
  logic       [               1:0]                  bid;
  logic       [               1:0]                  bresp;

  // Matcher tap and match rings. Entries and consumer writes are tied off, the matcher
  // always has room, and the control outputs are checked for known values.
  logic       [MAX_STREAMS-1:0]                     tap_issue;
  logic                                             tap_beat_valid;
  logic       [MAX_STREAMS-1:0]                     tap_commit;
  logic       [MAX_STREAMS*RING_IDX_W-1:0]          tap_commit_idx;
  logic       [MAX_STREAMS-1:0]                     tap_discard;
  logic       [MAX_STREAMS-1:0]                     tap_done;
  logic                                             mentry_ready;
  logic       [MAX_STREAMS-1:0]                     mentry_ended;
  logic       [MAX_STREAMS*RING_IDX_W-1:0]          mring_prod_idx;
  logic       [MAX_STREAMS*RING_IDX_W-1:0]          mring_cons_idx;
  logic       [MAX_STREAMS*EPOCH_W-1:0]             mring_ring_epoch;
  logic       [MAX_STREAMS*(RING_IDX_W+1)-1:0]      mring_fill;
  logic       [MAX_STREAMS-1:0]                     mring_full;
  logic       [MAX_STREAMS-1:0]                     mring_written;
  logic       [MAX_STREAMS-1:0]                     mring_found;
  logic       [MAX_STREAMS-1:0]                     mring_drop_full;
  logic       [MAX_STREAMS-1:0]                     mring_drop_window;
  logic       [MAX_STREAMS-1:0]                     mring_drop_bus;

  always #1.1765 clk = !clk;

`ifdef BS_GATE_RTL
  bs_wr_flat dut (
`else
  bs_wr dut (
`endif
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .out_epoch               (out_epoch),
      .halt                    (halt),
      .idle                    (idle),
      .\rec[0].valid           (rec_valid[0]),
      .\rec[0].beat            (rec_beat[0]),
      .\rec[0].data            (rec_data[0]),
      .\rec[0].stream          (rec_stream[0]),
      .\rec[0].frame           (rec_frame[0]),
      .\rec[0].epoch           (rec_epoch[0]),
      .\rec[0].slot            (rec_slot[0]),
`ifndef BS_GATE_LAYOUT
      .\rec[1].valid           (rec_valid[1]),
      .\rec[1].beat            (rec_beat[1]),
      .\rec[1].data            (rec_data[1]),
      .\rec[1].stream          (rec_stream[1]),
      .\rec[1].frame           (rec_frame[1]),
      .\rec[1].epoch           (rec_epoch[1]),
      .\rec[1].slot            (rec_slot[1]),
      .\rec[2].valid           (rec_valid[2]),
      .\rec[2].beat            (rec_beat[2]),
      .\rec[2].data            (rec_data[2]),
      .\rec[2].stream          (rec_stream[2]),
      .\rec[2].frame           (rec_frame[2]),
      .\rec[2].epoch           (rec_epoch[2]),
      .\rec[2].slot            (rec_slot[2]),
`endif
      .\credit.release_valid   (release_valid),
      .\credit.release_slot    (release_slot),
      .\credit.ring_fill       (ring_fill),
      .\credit.out_halted      (out_halted),
      .cons_wr                 (cons_wr),
      .cons_wr_idx             (cons_wr_idx),
      .cons_wr_epoch           (cons_wr_epoch),
      .prod_idx                (prod_idx),
      .cons_idx                (cons_idx),
      .ring_epoch              (ring_epoch),
      .resolve                 (resolve),
      .ring_full_evt           (ring_full_evt),
      .ring_thresh             (ring_thresh),
      .out_error               (out_error),
      .frame_done              ('0),
      .frame_done_tag          ('0),
      .\tap.room               ('1),
      .\tap.issue              (tap_issue),
      .\tap.beat_valid         (tap_beat_valid),
      .\tap.beat_stream        (),
      .\tap.beat_epoch         (),
      .\tap.beat               (),
      .\tap.beat_data          (),
      .\tap.commit             (tap_commit),
      .\tap.commit_idx         (tap_commit_idx),
      .\tap.discard            (tap_discard),
      .\tap.done               (tap_done),
      .\tap.done_tag           (),
      .\mentry.valid           (1'b0),
      .\mentry.ready           (mentry_ready),
      .\mentry.stream          ('0),
      .\mentry.entry           ('0),
      .\mentry.ended           (mentry_ended),
      .\mring.cons_wr          ('0),
      .\mring.cons_wr_idx      ('0),
      .\mring.cons_wr_epoch    ('0),
      .\mring.prod_idx         (mring_prod_idx),
      .\mring.cons_idx         (mring_cons_idx),
      .\mring.ring_epoch       (mring_ring_epoch),
      .\mring.fill             (mring_fill),
      .\mring.full             (mring_full),
      .\mring.written          (mring_written),
      .\mring.found            (mring_found),
      .\mring.drop_full        (mring_drop_full),
      .\mring.drop_window      (mring_drop_window),
      .\mring.drop_bus         (mring_drop_bus),
      .awvalid                 (awvalid),
      .awready                 (awready),
      .awid                    (awid),
      .awaddr                  (awaddr),
      .awlen                   (awlen),
      .awsize                  (awsize),
      .awburst                 (awburst),
      .awlock                  (awlock),
      .awcache                 (awcache),
      .awprot                  (awprot),
      .awqos                   (awqos),
      .wvalid                  (wvalid),
      .wready                  (wready),
      .wdata                   (wdata),
      .wstrb                   (wstrb),
      .wlast                   (wlast),
      .bvalid                  (bvalid),
      .bready                  (bready),
      .bid                     (bid),
      .bresp                   (bresp)
  );

  int errors = 0;

  task automatic fail(input string what);
    $display("ERROR %0t: %s", $time, what);
    errors++;
  endtask

  // Control outputs, which must be known whenever reset is not asserted
  function automatic string unknown_outputs();
    string names = "";
    if ($isunknown(idle)) names = {names, " idle"};
    if ($isunknown(awvalid)) names = {names, " awvalid"};
    if ($isunknown(wvalid)) names = {names, " wvalid"};
    if ($isunknown(bready)) names = {names, " bready"};
    if ($isunknown(release_valid)) names = {names, " release_valid"};
    if ($isunknown(ring_fill)) names = {names, " ring_fill"};
    if ($isunknown(out_halted)) names = {names, " out_halted"};
    if ($isunknown(prod_idx)) names = {names, " prod_idx"};
    if ($isunknown(cons_idx)) names = {names, " cons_idx"};
    if ($isunknown(ring_epoch)) names = {names, " ring_epoch"};
    if ($isunknown(resolve.valid)) names = {names, " resolve.valid"};
    if ($isunknown(ring_full_evt)) names = {names, " ring_full_evt"};
    if ($isunknown(ring_thresh)) names = {names, " ring_thresh"};
    if ($isunknown(out_error)) names = {names, " out_error"};
    if ($isunknown(tap_issue)) names = {names, " tap.issue"};
    if ($isunknown(tap_beat_valid)) names = {names, " tap.beat_valid"};
    if ($isunknown(tap_commit)) names = {names, " tap.commit"};
    if ($isunknown(tap_commit_idx)) names = {names, " tap.commit_idx"};
    if ($isunknown(tap_discard)) names = {names, " tap.discard"};
    if ($isunknown(tap_done)) names = {names, " tap.done"};
    if ($isunknown(mentry_ready)) names = {names, " mentry.ready"};
    if ($isunknown(mentry_ended)) names = {names, " mentry.ended"};
    if ($isunknown({mring_prod_idx, mring_cons_idx, mring_ring_epoch, mring_fill, mring_full})) begin
      names = {names, " mring indices"};
    end
    if ($isunknown({mring_written, mring_found, mring_drop_full, mring_drop_window, mring_drop_bus}))
    begin
      names = {names, " mring events"};
    end
    return names;
  endfunction

  function automatic logic [127:0] beat_data(input int record, input int beat);
    return {32'(record), 32'(beat), 32'hA5C3_0000 + 32'(beat), ~32'(record * 16 + beat)};
  endfunction

  // One record from an engine, one beat a cycle
  task automatic send_record(input int engine, input int slot, input int record);
    for (int beat = 0; beat < REC_BEATS; beat++) begin
      rec_valid[engine] <= 1'b1;
      rec_beat[engine] <= BEAT_W'(beat);
      rec_data[engine] <= beat_data(record, beat);
      rec_stream[engine] <= STREAM_W'(STREAM);
      rec_frame[engine] <= '0;
      rec_epoch[engine] <= 2'd1;
      rec_slot[engine] <= SLOT_W'(slot);
      @(posedge clk);
    end
    // One idle cycle, so that the next record does not assign rec_valid a second time in
    // this time step, which Verilator 5.052 resolves in the wrong order
    rec_valid[engine] <= 1'b0;
    @(posedge clk);
  endtask

  // AXI subordinate: accept bursts, check them against the expected records, answer OKAY
  int          bursts_seen = 0;
  int          beats_seen = 0;
  logic [39:0] exp_addr    [3] = '{RING_BASE, 40'h84_0000_1000, RING_BASE + 40'd144};
  logic [ 7:0] exp_len     [3] = '{8'd7, 8'd0, 8'd8};
  int          exp_record  [3] = '{0, 0, 1};
  int          exp_first   [3] = '{0, 8, 0};
  int          w_burst = 0;
  int          w_beat = 0;
  int          b_due = 0;
  bit          last_accepted = 1'b0;
  bit          response_taken = 1'b0;

  // Handshakes are sampled on the falling edge, where no output of the netlist is moving.
  // The count of responses due changes at the next rising edge, as the transfers do.
  always @(negedge clk) begin
    last_accepted = 1'b0;
    response_taken = 1'b0;
    if (rst_n) begin
      if (awvalid && awready) begin
        if (bursts_seen >= 3) begin
          fail("burst beyond the expected three");
        end else if (awaddr !== exp_addr[bursts_seen] || awlen !== exp_len[bursts_seen]
                     || awid !== 2'(STREAM) || awsize !== 3'd4 || awburst !== 2'b01) begin
          fail($sformatf("burst %0d: addr %h len %0d id %0d", bursts_seen, awaddr, awlen, awid));
        end
        bursts_seen <= bursts_seen + 1;
      end
      if (wvalid && wready) begin
        if (wdata !== beat_data(exp_record[w_burst], exp_first[w_burst] + w_beat)) begin
          fail($sformatf("burst %0d beat %0d: data %h", w_burst, w_beat, wdata));
        end
        if (wlast !== (w_beat == int'(exp_len[w_burst]))) begin
          fail($sformatf("burst %0d beat %0d: wlast %b", w_burst, w_beat, wlast));
        end
        if (wlast) begin
          w_burst <= w_burst + 1;
          w_beat <= 0;
          last_accepted = 1'b1;
        end else begin
          w_beat <= w_beat + 1;
        end
        beats_seen <= beats_seen + 1;
      end
      response_taken = bvalid && bready;
    end
  end

  always @(posedge clk) begin
    b_due <= b_due + int'(last_accepted) - int'(response_taken);
  end

  assign bvalid = rst_n && (b_due > 0);
  assign bid = 2'(STREAM);
  assign bresp = 2'b00;

  // Resolves, slot releases and the tap
  int emitted = 0;
  int released = 0;
  int tap_issues = 0;
  int tap_beats = 0;
  int tap_commits = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (resolve.valid) begin
        if (resolve.stream !== STREAM_W'(STREAM) || resolve.reason !== RSN_EMITTED) begin
          fail($sformatf("resolve stream %0d reason %0d", resolve.stream, resolve.reason));
        end
        emitted <= emitted + 1;
      end
      if (release_valid != '0) begin
        released <= released + $countones(release_valid);
      end
      if (tap_issue != '0) begin
        tap_issues <= tap_issues + $countones(tap_issue);
      end
      if (tap_beat_valid) begin
        tap_beats <= tap_beats + 1;
      end
      if (tap_commit != '0) begin
        tap_commits <= tap_commits + $countones(tap_commit);
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    halt = 1'b0;
    awready = 1'b1;
    wready = 1'b1;
    cfg = '0;
    out_epoch = '0;
    rec_valid = '0;
    rec_beat = '0;
    rec_data = '0;
    rec_stream = '0;
    rec_frame = '0;
    rec_epoch = '0;
    rec_slot = '0;
    cons_wr = '0;
    cons_wr_idx = '0;
    cons_wr_epoch = '0;

    // Reset from X
    repeat (10) @(posedge clk);
    #0.1;
    if (awvalid !== 1'b0 || wvalid !== 1'b0 || bready !== 1'b0) begin
      fail("AXI valid or ready not low in reset");
    end
    rst_n = 1'b1;
    for (int cycle = 0; cycle < 20; cycle++) begin
      @(posedge clk);
      #0.1;
      if (unknown_outputs() != "") begin
        fail($sformatf("unknown %0d cycles after reset:%s", cycle, unknown_outputs()));
      end
    end
    if (idle !== 1'b1) begin
      fail("not idle after reset");
    end

    // Ring of stream 1, window covering the ring, taken by an output epoch change
    cfg[STREAM][1].enable = 1'b1;
    cfg[STREAM][1].weight = 8'd1;
    cfg[STREAM][1].ring_base = RING_BASE;
    cfg[STREAM][1].ring_records = RING_IDX_W'(RING_RECORDS);
    cfg[STREAM][1].win_base = RING_BASE;
    cfg[STREAM][1].win_limit = RING_BASE + 40'(144 * RING_RECORDS);
    @(posedge clk);
    out_epoch[STREAM] <= 2'd1;
    repeat (3) @(posedge clk);
    #0.1;
    if (ring_epoch[STREAM] !== 2'd1) begin
      fail($sformatf("ring epoch %0d after the switch", ring_epoch[STREAM]));
    end
    @(posedge clk);

    // Two records: the first crosses a 4 KB boundary
    send_record(0, 0, 0);
    send_record(LAST_ENGINE, 3, 1);
    for (int cycle = 0; cycle < 400 && prod_idx[STREAM] != 2; cycle++) begin
      @(posedge clk);
      #0.1;
      if (unknown_outputs() != "") begin
        fail({"unknown in traffic:", unknown_outputs()});
        break;
      end
    end
    repeat (9) @(posedge clk);
    #0.1;

    if (bursts_seen != 3 || beats_seen != 18) begin
      fail($sformatf("%0d bursts and %0d beats, expected 3 and 18", bursts_seen, beats_seen));
    end
    if (prod_idx[STREAM] !== 16'd2) begin
      fail($sformatf("producer index %0d, expected 2", prod_idx[STREAM]));
    end
    if (emitted != 2 || released != 2) begin
      fail($sformatf("%0d resolves and %0d releases, expected 2 each", emitted, released));
    end
    if (tap_issues != 2 || tap_beats != 18 || tap_commits != 2) begin
      fail($sformatf("%0d tap issues, %0d beats and %0d commits, expected 2, 18 and 2",
                     tap_issues, tap_beats, tap_commits));
    end
    if (ring_fill[STREAM] !== 17'd2) begin
      fail($sformatf("ring fill %0d, expected 2", ring_fill[STREAM]));
    end
    if (idle !== 1'b1) begin
      fail("not idle at the end");
    end

    if (errors == 0) begin
      $display("PASS tb_wr_gate");
    end else begin
      $display("FAIL tb_wr_gate: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #100000;
    $display("FAIL tb_wr_gate: time-out");
    $finish;
  end

endmodule
