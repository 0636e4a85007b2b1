// Matcher unit testbench: record streams on the tap, a writer model on the entry port, and
// every entry compared with the matcher model
module tb_match
  import bs_pkg::*;
  import bs_tlm_match_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int MAX_WIDTH   = 1280,
    parameter int MAX_HEIGHT  = 800,
    parameter int MATCH_PTS   = 256
);
  localparam int BX_W = $clog2(MAX_WIDTH / 32 + 2);
  localparam int BY_W = $clog2(MAX_HEIGHT / 32 + 2);
  localparam int CLEAR_CYCLES = 1 << (BX_W + BY_W);
  localparam int HALT_DRAIN = 4 * (MATCH_VISIT_MAX + 32);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  bs_cfg_t [NUM_STREAMS-1:0][1:0] cfg;
  bs_cfg_t [NUM_STREAMS-1:0][1:0] cfg_next;
  logic [NUM_STREAMS-1:0][EPOCH_W-1:0] out_epoch;
  logic                           halt;
  logic                           idle;
  logic [NUM_STREAMS-1:0]         match_busy;
  logic [NUM_STREAMS-1:0]         not_stored;
  logic [NUM_STREAMS-1:0]         match_done;

  bs_mtap_if tap ();
  bs_mentry_if entry ();

  bs_match #(
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_WIDTH  (MAX_WIDTH),
      .MAX_HEIGHT (MAX_HEIGHT),
      .MATCH_PTS  (MATCH_PTS)
  ) dut (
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

  // Run control
  string test_name;
  int unsigned seed;
  longint cycle;
  longint progress;
  longint max_cycles;
  longint stall_cycles;
  int reset_request;
  int reset_left;
  bit halt_request;
  bit force_ready;

  function automatic void fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1);
  endfunction

`include "bs_match_tb_stim.svh"
`include "bs_match_tb_check.svh"

  // Stimulus state after a reset
  task automatic clear_runtime();
    for (int k = 0; k < NUM_STREAMS; k++) begin
      plan[k].delete();
      beat_ptr[k] = 0;
      end_ptr[k] = 0;
      head_due[k] = -1;
      done_held[k] = 1'b0;
      last_end[k] = 0;
      live[k].delete();
      taken_list[k].delete();
      stored_q[k].delete();
      not_stored_q[k].delete();
      dones_issued[k] = 0;
      ended_q[k].delete();
      ended_due[k].delete();
      answer_max[k].delete();
      dones[k].delete();
      taken_ends[k] = 0;
      open_queries[k] = 0;
      done_ready[k] = 0;
      done_pulses[k] = 0;
      done_covered[k] = 0;
      out_gen[k] = 0;
      epoch_target[k] = 0;
      issue_cycle[k] = -8;
      newest_commit[k] = -1;
      last_swap[k] = -1;
      release_time[k].delete();
      release_ptr[k] = 0;
      model[k].reset();
    end
    issued_records.delete();
    sending = null;
    in_flight = 0;
    out_epoch <= '0;
    tap.issue <= '0;
    tap.beat_valid <= 1'b0;
    tap.commit <= '0;
    tap.discard <= '0;
    tap.done <= '0;
    entry.ended <= '0;
  endtask

  // Watchdogs
  task automatic watchdog();
    if (cycle > max_cycles || cycle - progress > stall_cycles) begin
      foreach (active[i]) begin
        int k = active[i];
        $display("stream %0d: event %0d of %0d, beats at %0d", k, end_ptr[k], plan[k].size(),
                 beat_ptr[k]);
        $display("  expected entries %0d, waiting queries %0d, open %0d, busy %0d",
                 model[k].out.size(), model[k].waiting(), open_queries[k], match_busy[k]);
        if (open_queries[k] > 0) dump_stream(k);
      end
      $display("in flight %0d, idle %0d, halt %0d", in_flight, idle, halt);
      fail(cycle > max_cycles ? "cycle limit reached" : "no progress");
    end
  endtask

  // One clock of the testbench: outputs of the cycle that ends here are checked, then the
  // inputs of the cycle that starts here are driven
  // Banks take a write in the cycle after it
  always @(posedge clk) cfg <= cfg_next;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    watchdog();

    if (reset_request > 0) begin
      clear_runtime();
      reset_left = reset_request;
      reset_request = 0;
      rst_n <= 1'b0;
    end else if (!rst_n) begin
      if (!rst_n_q) check_reset_outputs();
      if (reset_left > 0) reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        reset_end = cycle;
        first_after_reset = 1'b1;
      end
    end else begin
      observe_entries();
      check_outputs(cycle - 1);
    end
    rst_n_q = rst_n;

    if (reset_left == 0) begin
      if (halt_request && !halt) halt_since = cycle;
      halt <= halt_request;
      drive_writer();
      drive_ends();
      drive_epochs();
      drive_issue();
      drive_beats();
    end
  end

`include "bs_match_tb_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000000;
    if (!$value$plusargs("stall_cycles=%d", stall_cycles)) stall_cycles = 200000;
    void'($urandom(seed));
    read_knobs();
    for (int k = 0; k < NUM_STREAMS; k++) model[k] = new(MATCH_PTS);
    cycle = 0;
    progress = 0;
    halt = 1'b0;
    halt_request = 1'b0;
    force_ready = 1'b0;
    cfg_next = '0;
    out_epoch = '0;
    tap.issue = '0;
    tap.beat_valid = 1'b0;
    tap.commit = '0;
    tap.discard = '0;
    tap.done = '0;
    tap.commit_idx = '0;
    tap.done_tag = '0;
    tap.beat_stream = '0;
    tap.beat_epoch = '0;
    tap.beat = '0;
    tap.beat_data = '0;
    entry.ready = 1'b0;
    entry.ended = '0;
    reset_request = 4;

    case (test_name)
      "random": test_random();
      "one_bucket": test_one_bucket();
      "done_race": test_done_race();
      "sparse": test_sparse();
      "cut_epoch": test_cut_epoch();
      "third_region": test_third_region();
      "reset": test_reset();
      "wrap": test_wrap();
      "stall": test_stall();
      "clear_time": test_clear_time();
      "halt_start": test_halt_start();
      "backlog": test_backlog();
      "arms": test_arms();
      "done_alias": test_done_alias();
      "swap": test_swap();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("entries %0d: found %0d, ratio %0d, no previous %0d, previous cut %0d, capped %0d",
             total_entries(), found_seen, ratio_seen, no_prev_seen, prev_cut_seen, capped_seen);
    $display("equal best and second %0d", tie_seen);
    $display("not stored %0d, records %0d, dropped under halt %0d, cycles %0d", total_not_stored(),
             records_made, records_dropped, cycle);
    $display("picks held for room %0d", room_waits);
    $display("frames committed after the next frame %0d, %0d of them ahead of the done before",
             swaps, swaps_before_done);
    $display("TEST PASSED");
    $finish;
  end
endmodule
