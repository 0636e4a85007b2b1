// Record writer testbench: engine models, a scheduler that keeps ring space, an AXI
// memory with backpressure, late and failing responses, the matcher's pending places, and
// a consumer that checks every record it takes from a ring against a reference written
// from the writer specification.
module tb_wr
  import bs_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int NUM_ENGINES = 3
);
  localparam int AXI_ID_W = 2;
  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT connections
  bs_cfg_t     [NUM_STREAMS-1:0][           1:0] cfg;
  logic        [NUM_STREAMS-1:0][   EPOCH_W-1:0] out_epoch;
  logic                                          halt;
  logic                                          idle;
  logic        [NUM_STREAMS-1:0]                 cons_wr;
  logic        [NUM_STREAMS-1:0][RING_IDX_W-1:0] cons_wr_idx;
  logic        [NUM_STREAMS-1:0][   EPOCH_W-1:0] cons_wr_epoch;
  logic        [NUM_STREAMS-1:0][RING_IDX_W-1:0] prod_idx;
  logic        [NUM_STREAMS-1:0][RING_IDX_W-1:0] cons_idx;
  logic        [NUM_STREAMS-1:0][   EPOCH_W-1:0] ring_epoch;
  bs_resolve_t                                   resolve;
  logic        [NUM_STREAMS-1:0]                 ring_full_evt;
  logic        [NUM_STREAMS-1:0]                 ring_thresh;
  logic        [NUM_STREAMS-1:0]                 out_error;
  logic                                          awvalid;
  logic                                          awready;
  logic        [   AXI_ID_W-1:0]                 awid;
  logic        [     ADDR_W-1:0]                 awaddr;
  logic        [            7:0]                 awlen;
  logic        [            2:0]                 awsize;
  logic        [            1:0]                 awburst;
  logic                                          awlock;
  logic        [            3:0]                 awcache;
  logic        [            2:0]                 awprot;
  logic        [            3:0]                 awqos;
  logic                                          wvalid;
  logic                                          wready;
  logic        [ AXI_DATA_W-1:0]                 wdata;
  logic        [ AXI_STRB_W-1:0]                 wstrb;
  logic                                          wlast;
  logic                                          bvalid;
  logic                                          bready;
  logic        [   AXI_ID_W-1:0]                 bid;
  logic        [            1:0]                 bresp;

  logic        [NUM_STREAMS-1:0]                 frame_done;
  logic        [NUM_STREAMS-1:0][    FTAG_W-1:0] frame_done_tag;

  bs_rec_if rec[NUM_ENGINES] ();
  bs_credit_if credit ();
  bs_mtap_if tap ();
  bs_mentry_if mentry ();
  bs_mring_if mring ();

  bs_wr #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_ENGINES(NUM_ENGINES),
      .AXI_ADDR_W (ADDR_W),
      .AXI_ID_W   (AXI_ID_W)
  ) dut (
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

  // Match entry driver and match ring consumer
  logic                                   ent_valid;
  logic [STREAM_W-1:0]                    ent_stream;
  bs_match_entry_t                        ent_data;
  logic [NUM_STREAMS-1:0]                 mcons_wr;
  logic [NUM_STREAMS-1:0][RING_IDX_W-1:0] mcons_idx;
  logic [NUM_STREAMS-1:0][   EPOCH_W-1:0] mcons_epoch;

  assign mentry.valid = ent_valid;
  assign mentry.stream = ent_stream;
  assign mentry.entry = ent_data;
  assign mring.cons_wr = MAX_STREAMS'(mcons_wr);
  always_comb begin
    mring.cons_wr_idx = '0;
    mring.cons_wr_epoch = '0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      mring.cons_wr_idx[k] = mcons_idx[k];
      mring.cons_wr_epoch[k] = mcons_epoch[k];
    end
  end

  // Test knobs
  string test_name;
  int unsigned seed;
  int aw_stall_pct;
  int w_stall_pct;
  int b_latency_max;
  int errors;
  longint cycle;

  task automatic fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1);
  endtask

  function automatic int urand(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        $display("stream %0d: in flight %0d, producer %0d, consumer %0d, fill %0d, halted %0d", k,
                 in_flight[k], prod_idx[k], cons_idx[k], credit.ring_fill[k], credit.out_halted[k]);
      end
      $display("records %0d, idle %0d", next_id, idle);
      fail("watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Reference of the rings

  typedef logic [AXI_DATA_W-1:0] beat_t;

  typedef struct {
    int    id;
    int    stream;
    logic [FTAG_W-1:0] frame;
    logic [EPOCH_W-1:0] epoch;
    beat_t beats[REC_BEATS];
    int abort_beat;
    int refill_stream;
    bs_reason_e ref_reason;
    int ref_index;
  } record_t;

  record_t records[int];
  int next_id;

  // Per stream reference state
  int ref_alloc[NUM_STREAMS];
  int ref_slot[NUM_STREAMS];
  bit ref_halted[NUM_STREAMS];
  int ref_emitted[NUM_STREAMS];
  int ref_window[NUM_STREAMS];
  int ref_bus_error[NUM_STREAMS];
  int ref_ring_full[NUM_STREAMS];
  int ring_full_expected[NUM_STREAMS];
  int ref_places_left[NUM_STREAMS];
  bit overcommit[NUM_STREAMS];
  int ring_content[NUM_STREAMS][int];  // index -> record id
  int ref_epoch[NUM_STREAMS];
  int ref_ring_epoch[NUM_STREAMS];
  logic [ADDR_W-1:0] err_lo[NUM_STREAMS];
  logic [ADDR_W-1:0] err_hi[NUM_STREAMS];

  // Observed
  int got_emitted[NUM_STREAMS];
  int got_window[NUM_STREAMS];
  int got_bus_error[NUM_STREAMS];
  int got_ring_full[NUM_STREAMS];
  int got_out_error[NUM_STREAMS];
  int in_flight[NUM_STREAMS];
  int consumed[NUM_STREAMS];

  function automatic bs_cfg_t active_cfg(input int k);
    return cfg[k][out_epoch[k][0]];
  endfunction

  function automatic int ring_n(input int k);
    return int'(active_cfg(k).ring_records);
  endfunction

  // A record reaches its stream in completion order
  function automatic void ref_complete(input int id);
    int k = records[id].stream;
    bs_cfg_t c = active_cfg(k);
    logic [ADDR_W:0] addr;
    logic [ADDR_W:0] last;
    records[id].ref_index = -1;
    records[id].ref_reason = RSN_BUS_ERROR;
    if (ref_halted[k]) begin
      ref_bus_error[k]++;
      return;
    end
    if (ring_full_expected[k] > 0 || ref_places_left[k] == 0) begin
      if (ring_full_expected[k] > 0) ring_full_expected[k]--;
      ref_ring_full[k]++;
      records[id].ref_reason = RSN_RING_FULL;
      return;
    end
    addr = (ADDR_W + 1)'(c.ring_base) + (ADDR_W + 1)'(ref_slot[k] * REC_BYTES);
    last = addr + REC_BYTES;
    if (addr < (ADDR_W + 1)'(c.win_base) || last > (ADDR_W + 1)'(c.win_limit)) begin
      ref_window[k]++;
      records[id].ref_reason = RSN_WINDOW;
      return;
    end
    if (addr + REC_BYTES > (ADDR_W + 1)'(err_lo[k]) && addr < (ADDR_W + 1)'(err_hi[k])) begin
      ref_bus_error[k]++;
      ref_halted[k] = 1'b1;
      return;
    end
    ring_content[k][ref_alloc[k]] = id;
    records[id].ref_index = ref_alloc[k];
    records[id].ref_reason = RSN_EMITTED;
    ref_emitted[k]++;
    if (ref_places_left[k] > 0) ref_places_left[k]--;
    ref_alloc[k] = (ref_alloc[k] + 1 == 2 * ring_n(k)) ? 0 : ref_alloc[k] + 1;
    ref_slot[k]  = (ref_slot[k] + 1 == ring_n(k)) ? 0 : ref_slot[k] + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Engines and dispatch

  bit slot_busy[NUM_ENGINES][CREDITS_PER_ENGINE];
  int engine_queue[NUM_ENGINES][$];
  int engine_slot_of[int];
  bit dispatch_on[NUM_STREAMS];
  int dispatch_pct;
  logic [FTAG_W-1:0] frame_tag[NUM_STREAMS];

  // Engine beat drivers
  logic [NUM_ENGINES-1:0] drv_valid;
  logic [NUM_ENGINES-1:0][BEAT_W-1:0] drv_beat;
  logic [NUM_ENGINES-1:0][AXI_DATA_W-1:0] drv_data;
  logic [NUM_ENGINES-1:0][STREAM_W-1:0] drv_stream;
  logic [NUM_ENGINES-1:0][FTAG_W-1:0] drv_frame;
  logic [NUM_ENGINES-1:0][EPOCH_W-1:0] drv_epoch;
  logic [NUM_ENGINES-1:0][SLOT_W-1:0] drv_slot;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_rec
    assign rec[e].valid  = drv_valid[e];
    assign rec[e].beat   = drv_beat[e];
    assign rec[e].data   = drv_data[e];
    assign rec[e].stream = drv_stream[e];
    assign rec[e].frame  = drv_frame[e];
    assign rec[e].epoch  = drv_epoch[e];
    assign rec[e].slot   = drv_slot[e];
  end

  int eng_beat[NUM_ENGINES];
  int eng_id[NUM_ENGINES];
  int beat_gap_pct;
  int abort_pct;
  int aborts;
  int aborts_on_last_beat;
  int refills_same_slot;
  int releases;

  // Free ring space seen by the dispatcher: committed fill from the writer plus points
  // still in flight must stay within the ring
  function automatic bit has_room(input int k);
    return int'(credit.ring_fill[k]) + in_flight[k] < ring_n(k);
  endfunction

  // A point with abort_beat 0 to 8 is aborted instead of making a record, in the cycle in
  // which its engine shows that beat of the record ahead of it, or in the first cycle its
  // engine is idle. Its slot is refilled at once with a point of refill_stream, unless that
  // is negative.
  task automatic dispatch_one(input int k, input int engine = -1, input int abort_beat = -1,
                              input int refill_stream = -1);
    int e;
    int s;
    int id;
    int found = 0;
    int start = (engine < 0) ? urand(0, NUM_ENGINES - 1) : engine;
    int tries = (engine < 0) ? NUM_ENGINES : 1;
    for (int i = 0; i < tries && !found; i++) begin
      e = (start + i) % NUM_ENGINES;
      for (s = 0; s < CREDITS_PER_ENGINE; s++) begin
        if (!slot_busy[e][s]) begin
          found = 1;
          break;
        end
      end
    end
    if (!found) return;
    id = next_id++;
    records[id].id = id;
    records[id].stream = k;
    records[id].frame = frame_tag[k];
    records[id].epoch = out_epoch[k];
    records[id].abort_beat = abort_beat;
    records[id].refill_stream = refill_stream;
    for (int b = 0; b < REC_BEATS; b++) begin
      records[id].beats[b] = {$urandom, $urandom, $urandom, 8'(b), 8'(k), 16'(id)};
    end
    slot_busy[e][s] = 1'b1;
    engine_slot_of[id] = s;
    engine_queue[e].push_back(id);
    in_flight[k]++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      drv_valid <= '0;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        eng_beat[e] = 0;
      end
    end else begin
      // Slot releases
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (credit.release_valid[e]) begin
          if (!slot_busy[e][credit.release_slot[e]]) begin
            fail($sformatf("release of free slot %0d of engine %0d", credit.release_slot[e], e));
          end
          slot_busy[e][credit.release_slot[e]] = 1'b0;
          releases++;
        end
      end

      // Reference completion order: beat 8 seen in engine order
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (drv_valid[e] && drv_beat[e] == BEAT_W'(REC_BEATS - 1)) begin
          ref_complete(eng_id[e]);
        end
      end

      // Aborts, which reach the scheduler and never the writer
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (engine_queue[e].size() != 0 &&
            records[engine_queue[e][0]].abort_beat >= 0 &&
            ((drv_valid[e] && records[engine_queue[e][0]].abort_beat == int'(drv_beat[e])) ||
             (!drv_valid[e] && eng_beat[e] == 0))) begin
          int id;
          id = engine_queue[e].pop_front();
          slot_busy[e][engine_slot_of[id]] = 1'b0;
          in_flight[records[id].stream]--;
          aborts++;
          if (drv_valid[e] && drv_beat[e] == BEAT_W'(REC_BEATS - 1)) aborts_on_last_beat++;
          if (records[id].refill_stream >= 0) begin
            dispatch_one(records[id].refill_stream, e);
            if (engine_slot_of[next_id-1] == engine_slot_of[id]) refills_same_slot++;
          end
        end
      end

      // Dispatch, starting from a different stream every cycle
      for (int i = 0; i < NUM_STREAMS; i++) begin
        int k;
        k = int'((cycle + i) % NUM_STREAMS);
        if (dispatch_on[k] && urand(0, 99) < dispatch_pct && has_room(k)) begin
          if (urand(0, 99) < abort_pct) dispatch_one(k, -1, urand(0, REC_BEATS), urand(0, 1) ? k : -1);
          else dispatch_one(k);
        end
      end

      // Beats, with random gaps
      for (int e = 0; e < NUM_ENGINES; e++) begin
        int b;
        b = -1;
        drv_valid[e] <= 1'b0;
        if (urand(0, 99) >= beat_gap_pct) begin
          if (eng_beat[e] == 0 && engine_queue[e].size() > 0 &&
              records[engine_queue[e][0]].abort_beat < 0) begin
            eng_id[e] = engine_queue[e].pop_front();
            b = 0;
          end else if (eng_beat[e] > 0) begin
            b = eng_beat[e];
          end
        end
        if (b >= 0) begin
          int id;
          id = eng_id[e];
          drv_valid[e]  <= 1'b1;
          drv_beat[e]   <= BEAT_W'(b);
          drv_data[e]   <= records[id].beats[b];
          drv_stream[e] <= STREAM_W'(records[id].stream);
          drv_frame[e]  <= records[id].frame;
          drv_epoch[e]  <= records[id].epoch;
          drv_slot[e]   <= SLOT_W'(engine_slot_of[id]);
          eng_beat[e] = (b == REC_BEATS - 1) ? 0 : b + 1;
        end
      end
    end
  end

  // Resolve events
  always @(posedge clk) begin
    if (rst_n && resolve.valid) begin
      int k;
      k = int'(resolve.stream);
      in_flight[k]--;
      if (in_flight[k] < 0) fail($sformatf("stream %0d resolved more records than it had", k));
      case (resolve.reason)
        RSN_EMITTED: got_emitted[k]++;
        RSN_WINDOW: got_window[k]++;
        RSN_BUS_ERROR: got_bus_error[k]++;
        RSN_RING_FULL: got_ring_full[k]++;
        default: fail($sformatf("unexpected resolve reason %0d", resolve.reason));
      endcase
      if (resolve.epoch != out_epoch[k]) begin
        fail($sformatf("stream %0d resolve of epoch %0d under %0d", k, resolve.epoch, out_epoch[k]
             ));
      end
    end
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (rst_n && out_error[k]) got_out_error[k]++;
      if (rst_n && ring_full_evt[k] && int'(credit.ring_fill[k]) != ring_n(k)) begin
        fail($sformatf("ring full event of stream %0d at fill %0d", k, credit.ring_fill[k]));
      end
      if (rst_n && int'(credit.ring_fill[k]) + in_flight[k] > ring_n(
              k
          ) && ring_n(
              k
          ) > 0 && !overcommit[k]) begin
        fail(
            $sformatf(
            "stream %0d fill %0d plus %0d in flight over ring", k, credit.ring_fill[k], in_flight[k]
            ));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference of the match rings. An entry is judged when the writer takes it, from the
  // memory's own responses: halted once an error response of its stream has come back,
  // else outside the window, else the ring full, else issued with the next match index.
  // An issued entry is written when its response is OKAY and no error response of its
  // stream came before it.

  // Bursts and responses of the memory below
  typedef struct {
    int id;
    logic [ADDR_W-1:0] addr;
    int beats;
    int entry;
    int entry_index;
  } burst_t;

  typedef struct {
    longint due;
    int id;
    logic [1:0] resp;
    int entry;
    int entry_index;
  } bresp_t;

  localparam int EV_WRITTEN = 0;
  localparam int EV_FOUND = 1;
  localparam int EV_FULL = 2;
  localparam int EV_WINDOW = 3;
  localparam int EV_BUS = 4;

  typedef struct {
    int entry;
    int index;
    logic [ADDR_W-1:0] addr;
  } entry_aw_t;

  // Entries taken and not yet ended, in the order taken, with their end once it is known
  typedef struct {
    int entry;
    int outcome;
  } entry_end_t;

  bs_match_entry_t entries[int];
  int entry_stream_of[int];
  int next_entry;

  logic [ADDR_W-1:0] mbase_cfg[NUM_STREAMS];
  int msize_cfg[NUM_STREAMS];

  bit entry_halted[NUM_STREAMS];
  int ref_malloc[NUM_STREAMS];
  int ref_mslot[NUM_STREAMS];
  int ref_mprod[NUM_STREAMS];
  int ref_mring_epoch[NUM_STREAMS];
  int mcons_model[NUM_STREAMS];
  int match_content[NUM_STREAMS][int];  // match index -> entry id
  entry_aw_t entry_aw[NUM_STREAMS][$];
  entry_end_t entry_pending[NUM_STREAMS][$];
  int ref_event[NUM_STREAMS][5];
  int got_event[NUM_STREAMS][5];
  int entry_out_error[NUM_STREAMS];
  int entry_bursts;
  int entries_taken;

  function automatic int msize(input int k);
    return int'(active_cfg(k).match_size);
  endfunction

  function automatic bit in_match_ring(input int k, input logic [ADDR_W-1:0] a);
    bs_cfg_t c = active_cfg(k);
    return (c.match_size != 0) && (a >= c.match_base)
        && ((ADDR_W + 1)'(a) < (ADDR_W + 1)'(c.match_base) + (ADDR_W + 1)'(16 * int'(c.match_size)));
  endfunction

  function automatic void note_event(input int k, input int id, input int ev);
    foreach (entry_pending[k][i]) begin
      if (entry_pending[k][i].entry == id) entry_pending[k][i].outcome = ev;
    end
    ref_event[k][ev]++;
    if (ev == EV_FOUND) ref_event[k][EV_WRITTEN]++;
    if (ev == EV_WINDOW || ev == EV_BUS) entry_out_error[k]++;
  endfunction

  task automatic entry_decided();
    int k = int'(mentry.stream);
    int id = int'(mentry.entry.ring_idx) | (int'(mentry.entry.frame_num) << 16);
    bs_cfg_t c = active_cfg(k);
    logic [ADDR_W:0] a = (ADDR_W + 1)'(c.match_base) + (ADDR_W + 1)'(16 * ref_mslot[k]);
    int used;
    entries_taken++;
    if (!entries.exists(id) || entry_stream_of[id] != k || entries[id] !== mentry.entry) begin
      fail($sformatf("match entry %0d taken with other data or stream", id));
    end
    used = ref_malloc[k] - mcons_model[k];
    if (used < 0) used += 2 * msize(k);
    entry_pending[k].push_back('{entry: id, outcome: -1});
    if (entry_halted[k]) begin
      note_event(k, id, EV_BUS);
    end else if (a < (ADDR_W + 1)'(c.win_base) || a + 16 > (ADDR_W + 1)'(c.win_limit)) begin
      note_event(k, id, EV_WINDOW);
    end else if (msize(k) == 0 || used >= msize(k)) begin
      note_event(k, id, EV_FULL);
    end else begin
      entry_aw_t x;
      x.entry = id;
      x.index = ref_malloc[k];
      x.addr  = a[ADDR_W-1:0];
      entry_aw[k].push_back(x);
      ref_malloc[k] = (ref_malloc[k] + 1 == 2 * msize(k)) ? 0 : ref_malloc[k] + 1;
      ref_mslot[k]  = (ref_mslot[k] + 1 == msize(k)) ? 0 : ref_mslot[k] + 1;
    end
  endtask

  task automatic entry_answered(input bresp_t r);
    int k = r.id;
    if (r.resp != 2'b00 || entry_halted[k]) begin
      note_event(k, r.entry, EV_BUS);
    end else begin
      if (r.entry_index != ref_mprod[k]) begin
        fail($sformatf("stream %0d entry index %0d written, producer %0d", k, r.entry_index,
                       ref_mprod[k]));
      end
      match_content[k][r.entry_index] = r.entry;
      ref_mprod[k] = (ref_mprod[k] + 1 == 2 * msize(k)) ? 0 : ref_mprod[k] + 1;
      note_event(k, r.entry, entries[r.entry].flags[MFLAG_FOUND] ? EV_FOUND : EV_WRITTEN);
    end
  endtask

  // ---------------------------------------------------------------------------
  // AXI memory

  beat_t mem[logic [ADDR_W-1:0]];
  burst_t aw_q[$];
  bresp_t b_q[$];
  longint last_due[NUM_STREAMS];
  int w_beat;
  bit burst_error;
  int outstanding_bursts;
  int split_bursts;
  int w_beats;
  int error_bursts;
  bresp_t b_shown;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      aw_q.delete();
      b_q.delete();
      for (int k = 0; k < NUM_STREAMS; k++) last_due[k] = 0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      w_beat = 0;
      outstanding_bursts = 0;
    end else begin
      // Match entry taken in this cycle, judged before this cycle's response
      if (mentry.valid && mentry.ready) entry_decided();

      // AW
      if (awvalid && awready) begin
        burst_t b;
        b.id = int'(awid);
        b.addr = awaddr;
        b.beats = int'(awlen) + 1;
        b.entry = -1;
        b.entry_index = -1;
        if (in_match_ring(b.id, awaddr)) begin
          entry_aw_t x;
          if (entry_aw[b.id].size() == 0) fail($sformatf("unexpected burst at %h in the match ring", awaddr));
          x = entry_aw[b.id].pop_front();
          if (x.addr != awaddr || awlen != 0) begin
            fail($sformatf("stream %0d entry %0d at %h length %0d, expected %h", b.id, x.entry,
                           awaddr, awlen, x.addr));
          end
          b.entry = x.entry;
          b.entry_index = x.index;
          entry_bursts++;
        end
        if (awsize != 3'd4 || awburst != 2'b01 || wstrb != '1) fail("AW attributes");
        if (b.beats > REC_BEATS) fail("burst longer than a record");
        if ((awaddr & 40'hFFF) + 40'(b.beats * 16) > 40'h1000) fail("burst crosses 4 KB");
        if (awaddr[3:0] != 0) fail("unaligned burst");
        if (awaddr < active_cfg(
                b.id
            ).win_base || awaddr + 40'(b.beats * 16) > active_cfg(
                b.id
            ).win_limit) begin
          fail($sformatf("burst at %h outside the window of stream %0d", awaddr, b.id));
        end
        aw_q.push_back(b);
        if (b.beats < REC_BEATS) split_bursts++;
        outstanding_bursts++;
        if (outstanding_bursts > 8) fail("more than 8 bursts outstanding");
      end
      awready <= (urand(0, 99) >= aw_stall_pct);

      // W, in AW order
      if (wvalid && wready) begin
        burst_t b;
        logic [ADDR_W-1:0] a;
        if (aw_q.size() == 0) fail("W beat before its AW");
        b = aw_q[0];
        a = b.addr + ADDR_W'(w_beat * 16);
        if (w_beat == 0) begin
          burst_error = (b.addr + 40'(b.beats * 16) > err_lo[b.id]) && (b.addr < err_hi[b.id]);
        end
        if (!burst_error) mem[a] = wdata;
        w_beats++;
        if (wlast != (w_beat == b.beats - 1)) fail("wlast on the wrong beat");
        w_beat++;
        if (w_beat == b.beats) begin
          bresp_t r;
          void'(aw_q.pop_front());
          w_beat = 0;
          r.id   = b.id;
          r.resp = burst_error ? 2'b10 : 2'b00;
          r.entry = b.entry;
          r.entry_index = b.entry_index;
          if (burst_error) error_bursts++;
          r.due = cycle + longint'(urand(1, b_latency_max));
          if (r.due < last_due[b.id]) r.due = last_due[b.id];
          last_due[b.id] = r.due;
          b_q.push_back(r);
        end
      end
      wready <= (urand(0, 99) >= w_stall_pct);

      // B, in order per ID, any order across IDs
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        outstanding_bursts--;
        if (b_shown.entry >= 0) entry_answered(b_shown);
        if (b_shown.resp != 2'b00) begin
          if (b_shown.entry >= 0 && in_flight[b_shown.id] != 0) begin
            fail("test setup: entry bus error with records of its stream in flight");
          end
          if (b_shown.entry >= 0) ref_halted[b_shown.id] = 1'b1;
          entry_halted[b_shown.id] = 1'b1;
        end
      end
      if (!bvalid || bready) begin
        int pick;
        pick = -1;
        for (int i = 0; i < b_q.size(); i++) begin
          bit first_of_id;
          first_of_id = 1'b1;
          for (int j = 0; j < i; j++) if (b_q[j].id == b_q[i].id) first_of_id = 1'b0;
          if (first_of_id && b_q[i].due <= cycle && (pick < 0 || b_q[i].due < b_q[pick].due)) begin
            pick = i;
          end
        end
        if (pick >= 0 && !(bvalid && !bready)) begin
          bvalid <= 1'b1;
          bid <= AXI_ID_W'(b_q[pick].id);
          bresp <= b_q[pick].resp;
          b_shown = b_q[pick];
          b_q.delete(pick);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Consumer

  bit consume_on[NUM_STREAMS];
  int consume_all_req[NUM_STREAMS];
  int consume_pct;
  logic [NUM_STREAMS-1:0] auto_wr;
  logic [NUM_STREAMS-1:0][RING_IDX_W-1:0] auto_idx;
  logic [NUM_STREAMS-1:0][EPOCH_W-1:0] auto_epoch;
  logic [NUM_STREAMS-1:0] man_wr;
  logic [NUM_STREAMS-1:0][RING_IDX_W-1:0] man_idx;
  logic [NUM_STREAMS-1:0][EPOCH_W-1:0] man_epoch;

  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      cons_wr[k] = auto_wr[k] || man_wr[k];
      cons_wr_idx[k] = man_wr[k] ? man_idx[k] : auto_idx[k];
      cons_wr_epoch[k] = man_wr[k] ? man_epoch[k] : auto_epoch[k];
    end
  end

  task automatic check_record(input int k, input int index);
    check_at(k, active_cfg(k).ring_base, ring_n(k), index);
  endtask

  task automatic check_at(input int k, input logic [ADDR_W-1:0] base, input int n, input int index);
    int slot = (index >= n) ? index - n : index;
    logic [ADDR_W-1:0] a = base + ADDR_W'(slot * REC_BYTES);
    int id;
    if (!ring_content[k].exists(index))
      fail($sformatf("stream %0d index %0d has no record", k, index));
    id = ring_content[k][index];
    for (int b = 0; b < REC_BEATS; b++) begin
      if (!mem.exists(a + ADDR_W'(16 * b)) || mem[a+ADDR_W'(16*b)] !== records[id].beats[b]) begin
        fail($sformatf(
             "stream %0d index %0d beat %0d: memory %h, expected record %0d %h",
             k,
             index,
             b,
             mem.exists(
                 a + ADDR_W'(16 * b)
             ) ? mem[a+ADDR_W'(16*b)] : 'x,
             id,
             records[id].beats[b]
             ));
      end
    end
    ring_content[k].delete(index);
    consumed[k]++;
  endtask

  // Reads up to the producer index and hands the slots back
  task automatic consume(input int k, input int max_records);
    int p = int'(prod_idx[k]);
    int c = int'(cons_idx[k]);
    int n = ring_n(k);
    int count = 0;
    while (c != p && count < max_records) begin
      check_record(k, c);
      c = (c + 1 == 2 * n) ? 0 : c + 1;
      count++;
    end
    if (count > 0) begin
      auto_wr[k] <= 1'b1;
      auto_idx[k] <= RING_IDX_W'(c);
      auto_epoch[k] <= ring_epoch[k];
    end
  endtask

  // The consumer waits for its own write to land before it reads the indices again
  always @(posedge clk) begin
    if (!rst_n) begin
      auto_wr <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        auto_wr[k] <= 1'b0;
        if (consume_all_req[k] == 2) begin
          consume_all_req[k] = 1;
        end else if (consume_all_req[k] == 3) begin
          consume(k, 1 << 16);
          consume_all_req[k] = 2;
        end else if (consume_on[k] && urand(0, 99) < consume_pct && !auto_wr[k]) begin
          consume(k, urand(1, 8));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Match entries, their consumer, the tap and frame done. Their random choices come from
  // a generator of their own, so that the record traffic of a seed does not change when
  // entries are added.

  logic [31:0] entry_rng;

  function automatic int erand(input int lo, input int hi);
    entry_rng = entry_rng ^ (entry_rng << 13);
    entry_rng = entry_rng ^ (entry_rng >> 17);
    entry_rng = entry_rng ^ (entry_rng << 5);
    return lo + int'(entry_rng % 32'(hi - lo + 1));
  endfunction

  int entry_pct;
  bit entry_on[NUM_STREAMS];
  bit entry_keep_room[NUM_STREAMS];
  int entry_inflight[NUM_STREAMS];
  int entry_force[$];

  function automatic bs_match_entry_t new_entry(input int k);
    bs_match_entry_t d;
    int id = next_entry++;
    d.ring_idx = RING_IDX_W'(id);
    d.frame_num = FRAME_NUM_W'(id >> 16);
    d.best_idx = RING_IDX_W'(erand(0, 65535));
    d.flags = 8'(erand(0, 31));
    d.candidates = 8'(erand(0, 255));
    d.best_dist = 32'(erand(0, 1 << 22));
    d.second_dist = d.flags[MFLAG_FOUND] ? 32'(erand(0, 1 << 22)) : 32'hFFFF_FFFF;
    entries[id] = d;
    entry_stream_of[id] = k;
    return d;
  endfunction

  function automatic bit entry_room(input int k);
    return !entry_keep_room[k] || (int'(mring.fill[k]) + entry_inflight[k] < msize(k));
  endfunction

  // Entry driver: an entry stays on the port with its data until the writer takes it
  always @(posedge clk) begin
    if (!rst_n) begin
      ent_valid <= 1'b0;
    end else begin
      bit busy;
      int k;
      busy = ent_valid && !mentry.ready;
      for (int j = 0; j < NUM_STREAMS; j++) begin
        if (mentry.ended[j]) entry_inflight[j]--;
      end
      if (!busy) begin
        k = -1;
        if (entry_force.size() != 0) begin
          k = entry_force.pop_front();
        end else if (entry_pct > 0 && erand(0, 99) < entry_pct) begin
          int start;
          start = erand(0, NUM_STREAMS - 1);
          for (int i = 0; i < NUM_STREAMS && k < 0; i++) begin
            if (entry_on[(start+i)%NUM_STREAMS] && entry_room((start + i) % NUM_STREAMS)) begin
              k = (start + i) % NUM_STREAMS;
            end
          end
        end
        ent_valid <= (k >= 0);
        if (k >= 0) begin
          ent_stream <= STREAM_W'(k);
          ent_data <= new_entry(k);
          entry_inflight[k]++;
        end
      end
    end
  end

  // Entry ends against the reference, in order per stream, and out_error cycle by cycle.
  // The turns at the AW queue are counted from the writer's own request signals.
  int out_error_both[NUM_STREAMS];
  int entry_waits;
  int record_waits;

  always @(posedge clk) begin
    if (rst_n && dut.entry_req && !dut.entry_push) entry_waits++;
    if (rst_n && dut.rec_push_req && dut.rec_hold) record_waits++;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        int ev;
        int pulses;
        bit record_error;
        bit entry_error;
        ev = -1;
        pulses = 0;
        if (mring.written[k]) begin
          ev = mring.found[k] ? EV_FOUND : EV_WRITTEN;
          pulses++;
        end
        if (mring.drop_full[k]) begin
          ev = EV_FULL;
          pulses++;
        end
        if (mring.drop_window[k]) begin
          ev = EV_WINDOW;
          pulses++;
        end
        if (mring.drop_bus[k]) begin
          ev = EV_BUS;
          pulses++;
        end
        if (pulses > 1 || (mring.found[k] && !mring.written[k]) || mentry.ended[k] != (ev >= 0)) begin
          fail($sformatf("stream %0d entry events %b%b%b%b%b, ended %b", k, mring.written[k],
                         mring.found[k], mring.drop_full[k], mring.drop_window[k],
                         mring.drop_bus[k], mentry.ended[k]));
        end
        if (ev >= 0) begin
          entry_end_t head;
          got_event[k][ev]++;
          if (ev == EV_FOUND) got_event[k][EV_WRITTEN]++;
          if (entry_pending[k].size() == 0) fail($sformatf("stream %0d entry event %0d unexpected", k, ev));
          head = entry_pending[k].pop_front();
          if (head.outcome < 0) begin
            fail($sformatf("stream %0d entry event %0d ahead of the end of entry %0d", k, ev,
                           head.entry));
          end
          if (head.outcome != ev) begin
            fail($sformatf("stream %0d entry %0d ended as %0d, expected %0d", k, head.entry, ev,
                           head.outcome));
          end
        end
        record_error = resolve.valid && int'(resolve.stream) == k
            && (resolve.reason == RSN_WINDOW || resolve.reason == RSN_BUS_ERROR);
        entry_error = mring.drop_window[k] || mring.drop_bus[k];
        if (out_error[k] != (record_error || entry_error)) begin
          fail($sformatf("stream %0d out_error %0d with record error %0d, entry error %0d", k,
                         out_error[k], record_error, entry_error));
        end
        if (record_error && entry_error) out_error_both[k]++;
      end
    end
  end

  // Match ring consumer
  bit mconsume_on[NUM_STREAMS];
  int mconsume_all_req[NUM_STREAMS];
  int mconsume_max[NUM_STREAMS];
  int entries_consumed;

  task automatic check_entry_at(input int k, input logic [ADDR_W-1:0] base, input int n,
                                input int index);
    int slot = (index >= n) ? index - n : index;
    logic [ADDR_W-1:0] a = base + ADDR_W'(slot * MATCH_ENTRY_BYTES);
    int id;
    if (!match_content[k].exists(index)) fail($sformatf("stream %0d match index %0d has no entry", k, index));
    id = match_content[k][index];
    if (!mem.exists(a) || mem[a] !== AXI_DATA_W'(entries[id])) begin
      fail($sformatf("stream %0d match index %0d: memory %h, expected entry %0d %h", k, index,
                     mem.exists(a) ? mem[a] : 'x, id, entries[id]));
    end
    match_content[k].delete(index);
    entries_consumed++;
  endtask

  task automatic mconsume(input int k, input int max_entries);
    int p = int'(mring.prod_idx[k]);
    int c = int'(mring.cons_idx[k]);
    int n = msize(k);
    int count = 0;
    while (c != p && count < max_entries) begin
      check_entry_at(k, active_cfg(k).match_base, n, c);
      c = (c + 1 == 2 * n) ? 0 : c + 1;
      count++;
    end
    if (count > 0) begin
      mcons_wr[k] <= 1'b1;
      mcons_idx[k] <= RING_IDX_W'(c);
      mcons_epoch[k] <= mring.ring_epoch[k];
      mcons_model[k] = c;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      mcons_wr <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        mcons_wr[k] <= 1'b0;
        if (mconsume_all_req[k] == 2) begin
          mconsume_all_req[k] = 1;
        end else if (mconsume_all_req[k] == 3) begin
          mconsume(k, mconsume_max[k]);
          mconsume_all_req[k] = 2;
        end else if (mconsume_on[k] && !mcons_wr[k] && entry_pct > 0 && erand(0, 99) < 5) begin
          mconsume(k, erand(1, 8));
        end
      end
    end
  end

  // Tap: every beat that leaves belongs to the record being sent, and every record that
  // left gets its commit, at its reference index, or its discard, in order per stream
  int tap_record;
  int tap_next_beat;
  int tap_waiting[NUM_STREAMS][$];
  int tap_commits;
  int tap_discards;
  int tap_dones;
  logic [NUM_STREAMS-1:0] done_last;
  logic [NUM_STREAMS-1:0][FTAG_W-1:0] done_tag_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      tap_record = -1;
      tap_next_beat = 0;
      for (int k = 0; k < NUM_STREAMS; k++) tap_waiting[k].delete();
      done_last <= '0;
    end else begin
      if (tap.beat_valid) begin
        int id;
        int b;
        id = int'(tap.beat_data[15:0]);
        b = int'(tap.beat);
        if (b != tap_next_beat || (b != 0 && id != tap_record) || !records.exists(id)) begin
          fail($sformatf("tap beat %0d of record %0d, expected beat %0d of record %0d", b, id,
                         tap_next_beat, tap_record));
        end
        if (tap.beat_data !== records[id].beats[b] || int'(tap.beat_stream) != records[id].stream
            || tap.beat_epoch != records[id].epoch) begin
          fail($sformatf("tap beat %0d of record %0d: stream %0d epoch %0d data %h", b, id,
                         tap.beat_stream, tap.beat_epoch, tap.beat_data));
        end
        if (records[id].ref_reason == RSN_WINDOW || records[id].ref_reason == RSN_RING_FULL) begin
          fail($sformatf("tap beats of record %0d, which was not to be issued", id));
        end
        tap_record = id;
        tap_next_beat = (b == REC_BEATS - 1) ? 0 : b + 1;
        if (b == REC_BEATS - 1) tap_waiting[records[id].stream].push_back(id);
      end
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (tap.commit[k] || tap.discard[k]) begin
          int id;
          if (tap.commit[k] && tap.discard[k]) fail($sformatf("stream %0d commit and discard at once", k));
          if (tap_waiting[k].size() == 0) fail($sformatf("stream %0d tap end without a record", k));
          id = tap_waiting[k].pop_front();
          if (tap.commit[k] && (records[id].ref_reason != RSN_EMITTED
                                || int'(tap.commit_idx[k]) != records[id].ref_index)) begin
            fail($sformatf("stream %0d tap commit of index %0d for record %0d, reference %0d", k,
                           tap.commit_idx[k], id, records[id].ref_index));
          end
          if (tap.discard[k] && records[id].ref_reason != RSN_BUS_ERROR) begin
            fail($sformatf("stream %0d tap discard of record %0d", k, id));
          end
          if (tap.commit[k]) tap_commits++;
          else tap_discards++;
        end
        if (tap.done[k] != done_last[k] || (tap.done[k] && tap.done_tag[k] != done_tag_last[k])) begin
          fail($sformatf("stream %0d tap done %0d tag %0d after frame done %0d tag %0d", k,
                         tap.done[k], tap.done_tag[k], done_last[k], done_tag_last[k]));
        end
        if (tap.done[k]) begin
          tap_dones++;
          foreach (tap_waiting[k][i]) begin
            if (records[tap_waiting[k][i]].frame == tap.done_tag[k]) begin
              fail($sformatf("stream %0d tap done of tag %0d before the end of record %0d", k,
                             tap.done_tag[k], tap_waiting[k][i]));
            end
          end
        end
      end
      done_last <= frame_done;
      done_tag_last <= frame_done_tag;
    end
  end

  // Matcher pending places. An issue pulse reserves a place, the record's beat 0 takes
  // it, and it is freed some cycles after the record's commit or discard, in order, as the
  // matcher's queue pops. Room counts a reservation only from the third cycle after its
  // pulse, the latest the writer allows. Hold spans stop the pops for a while, as a frame
  // waiting for its region does. The choices come from a generator of their own.
  localparam int MATCH_PLACES = 16;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  logic [31:0] place_rng;

  function automatic int prand(input int lo, input int hi);
    place_rng = place_rng ^ (place_rng << 13);
    place_rng = place_rng ^ (place_rng >> 17);
    place_rng = place_rng ^ (place_rng << 5);
    return lo + int'(place_rng % 32'(hi - lo + 1));
  endfunction

  logic [NUM_STREAMS-1:0] match_room;
  logic [NUM_STREAMS-1:0] issue_age1;
  logic [NUM_STREAMS-1:0] issue_age2;
  int place_reserved[NUM_STREAMS];
  int place_taken[NUM_STREAMS];
  longint pop_due[NUM_STREAMS][$];
  longint last_pop_due[NUM_STREAMS];
  longint hold_until[NUM_STREAMS];
  int pop_delay_max;
  int room_hold_pm;
  int issues;
  int room_waits;
  int room_holds;

  assign tap.room = MAX_STREAMS'(match_room);

  always @(posedge clk) begin
    if (!rst_n) begin
      match_room <= '1;
      issue_age1 = '0;
      issue_age2 = '0;
      for (int k = 0; k < NUM_STREAMS; k++) begin
        place_reserved[k] = 0;
        place_taken[k] = 0;
        pop_due[k].delete();
        last_pop_due[k] = 0;
      end
    end else begin
      for (int k = NUM_STREAMS; k < MAX_STREAMS; k++) begin
        if (tap.issue[k]) fail($sformatf("issue pulse of stream %0d, which is not built", k));
      end
      if (tap.beat_valid && tap.beat == '0) begin
        int k;
        k = int'(tap.beat_stream);
        if (place_reserved[k] == 0) fail($sformatf("stream %0d beat 0 without an issue pulse", k));
        place_reserved[k]--;
        place_taken[k]++;
      end
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (tap.issue[k]) begin
          if (place_reserved[k] + place_taken[k] >= MATCH_PLACES) begin
            fail($sformatf("stream %0d record issued with all %0d pending places in use", k,
                           MATCH_PLACES));
          end
          place_reserved[k]++;
          issues++;
        end
        if (tap.commit[k] || tap.discard[k]) begin
          longint due;
          due = cycle + longint'(prand(0, pop_delay_max));
          if (due < last_pop_due[k]) due = last_pop_due[k];
          last_pop_due[k] = due;
          pop_due[k].push_back(due);
        end
        if (room_hold_pm > 0 && hold_until[k] <= cycle && prand(0, 999) < room_hold_pm) begin
          hold_until[k] = cycle + longint'(prand(1000, 5000));
          room_holds++;
        end
        if (pop_due[k].size() != 0 && pop_due[k][0] <= cycle && hold_until[k] <= cycle) begin
          void'(pop_due[k].pop_front());
          place_taken[k]--;
        end
        if (!halt && !match_room[k] && dut.candidate[k] != '0) room_waits++;
      end
      issue_age2 = issue_age1;
      issue_age1 = tap.issue[NUM_STREAMS-1:0];
      for (int k = 0; k < NUM_STREAMS; k++) begin
        match_room[k] <= place_reserved[k] + place_taken[k] - int'(issue_age1[k])
            - int'(issue_age2[k]) < MATCH_PLACES;
      end
    end
  end

  // Frame done: random pulses carry a tag that no record in flight has, and frame_done_now
  // raises the done of a drained frame as the ledger would
  int done_pct;
  int done_force[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_done <= '0;
    end else begin
      frame_done <= '0;
      if (done_force.size() != 0) begin
        int k;
        k = done_force.pop_front();
        frame_done[k] <= 1'b1;
        frame_done_tag[k] <= frame_tag[k];
      end else if (done_pct > 0) begin
        for (int k = 0; k < NUM_STREAMS; k++) begin
          if (erand(0, 999) < done_pct) begin
            frame_done[k] <= 1'b1;
            frame_done_tag[k] <= frame_tag[k] + 2'd2;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Settings

  task automatic set_stream(input int k, input int bank, input logic [ADDR_W-1:0] base, input int n,
                            input logic [ADDR_W-1:0] win_lo, input logic [ADDR_W-1:0] win_hi,
                            input int weight);
    cfg[k][bank] = '0;
    cfg[k][bank].enable = 1'b1;
    cfg[k][bank].ring_base = base;
    cfg[k][bank].ring_records = RING_IDX_W'(n);
    cfg[k][bank].ring_thresh = RING_IDX_W'(n / 2);
    cfg[k][bank].win_base = win_lo;
    cfg[k][bank].win_limit = win_hi;
    cfg[k][bank].weight = WEIGHT_W'(weight);
    cfg[k][bank].match_enable = (msize_cfg[k] != 0);
    cfg[k][bank].match_base = mbase_cfg[k];
    cfg[k][bank].match_size = RING_IDX_W'(msize_cfg[k]);
  endtask

  // Waits until nothing of the stream is in flight, then moves its output epoch
  task automatic switch_output(input int k, input logic [ADDR_W-1:0] base, input int n,
                               input logic [ADDR_W-1:0] win_lo, input logic [ADDR_W-1:0] win_hi,
                               input int weight);
    int bank = 1 - int'(out_epoch[k][0]);
    bit moved;
    bit match_moved;
    bit entries_were_on = entry_on[k];
    bit mconsume_was_on = mconsume_on[k];
    dispatch_on[k] = 1'b0;
    entry_on[k] = 1'b0;
    wait (in_flight[k] == 0 && entry_inflight[k] == 0);
    mconsume_on[k] = 1'b0;
    repeat (4) @(posedge clk);
    set_stream(k, bank, base, n, win_lo, win_hi, weight);
    moved = (base != active_cfg(k).ring_base) || (n != ring_n(k));
    match_moved = (mbase_cfg[k] != active_cfg(k).match_base) || (msize_cfg[k] != msize(k));
    @(negedge clk);
    out_epoch[k] = out_epoch[k] + 1'b1;
    @(posedge clk);
    #0;
    if (match_moved) begin
      if (match_content[k].size() != 0) fail("match ring moved with entries unread");
      ref_malloc[k] = 0;
      ref_mprod[k] = 0;
      mcons_model[k] = 0;
      ref_mring_epoch[k] = ref_mring_epoch[k] + 1;
    end else begin
      ref_malloc[k] = ref_mprod[k];
    end
    ref_mslot[k] = (ref_malloc[k] >= msize(k)) ? ref_malloc[k] - msize(k) : ref_malloc[k];
    entry_halted[k] = 1'b0;
    entry_on[k] = entries_were_on;
    mconsume_on[k] = mconsume_was_on;
    if (moved) begin
      ref_alloc[k] = 0;
      ref_slot[k]  = 0;
      if (ring_content[k].size() != 0) fail("ring moved with records unread");
      ref_ring_epoch[k] = ref_ring_epoch[k] + 1;
    end else begin
      ref_slot[k] = (ref_alloc[k] >= n) ? ref_alloc[k] - n : ref_alloc[k];
    end
    ref_halted[k] = 1'b0;
    frame_tag[k]  = frame_tag[k] + 1'b1;
  endtask

  task automatic drain_all();
    for (int k = 0; k < NUM_STREAMS; k++) dispatch_on[k] = 1'b0;
    for (int k = 0; k < NUM_STREAMS; k++) entry_on[k] = 1'b0;
    wait (entry_force.size() == 0);
    for (int k = 0; k < NUM_STREAMS; k++) wait (in_flight[k] == 0 && entry_inflight[k] == 0);
    for (int k = 0; k < NUM_STREAMS; k++) wait (engine_queue[k%NUM_ENGINES].size() == 0);
    repeat (20) @(posedge clk);
  endtask

  task automatic check_counts(input string where);
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (got_emitted[k] != ref_emitted[k] || got_window[k] != ref_window[k]
          || got_bus_error[k] != ref_bus_error[k]) begin
        fail($sformatf(
             "%s: stream %0d emitted/window/bus error %0d/%0d/%0d, expected %0d/%0d/%0d",
             where,
             k,
             got_emitted[k],
             got_window[k],
             got_bus_error[k],
             ref_emitted[k],
             ref_window[k],
             ref_bus_error[k]
             ));
      end
      if (got_ring_full[k] != ref_ring_full[k]) begin
        fail($sformatf(
             "%s: stream %0d ring full drops %0d, expected %0d",
             where,
             k,
             got_ring_full[k],
             ref_ring_full[k]
             ));
      end
      if (got_out_error[k] != ref_window[k] + ref_bus_error[k] + entry_out_error[k]
          - out_error_both[k]) begin
        fail($sformatf("%s: stream %0d out_error pulses %0d", where, k, got_out_error[k]));
      end
      if (int'(prod_idx[k]) != ref_alloc[k]) begin
        fail($sformatf(
             "%s: stream %0d producer %0d, expected %0d", where, k, prod_idx[k], ref_alloc[k]));
      end
      for (int ev = 0; ev < 5; ev++) begin
        if (got_event[k][ev] != ref_event[k][ev]) begin
          fail($sformatf("%s: stream %0d entry event %0d seen %0d times, expected %0d", where, k,
                         ev, got_event[k][ev], ref_event[k][ev]));
        end
      end
      if (entry_pending[k].size() != 0 || entry_aw[k].size() != 0) begin
        fail($sformatf("%s: stream %0d has %0d entry ends and %0d entry bursts still due", where,
                       k, entry_pending[k].size(), entry_aw[k].size()));
      end
      if (int'(mring.prod_idx[k]) != ref_mprod[k] || int'(mring.ring_epoch[k]) != ref_mring_epoch[k] % 4) begin
        fail($sformatf("%s: stream %0d match producer %0d epoch %0d, expected %0d epoch %0d", where,
                       k, mring.prod_idx[k], mring.ring_epoch[k], ref_mprod[k], ref_mring_epoch[k] % 4));
      end
      if (int'(ring_epoch[k]) != ref_ring_epoch[k] % 4) begin
        fail($sformatf(
             "%s: stream %0d ring epoch %0d, expected %0d",
             where,
             k,
             ring_epoch[k],
             ref_ring_epoch[k] % 4
             ));
      end
    end
    $write("cycle %0d %s: emitted/window/bus error", cycle, where);
    for (int k = 0; k < NUM_STREAMS; k++) begin
      $write(" %0d/%0d/%0d", got_emitted[k], got_window[k], got_bus_error[k]);
    end
    $write("\n");
    if (next_entry > 0) begin
      $write("cycle %0d %s: entries written/found/full/window/bus", cycle, where);
      for (int k = 0; k < NUM_STREAMS; k++) begin
        $write(" %0d/%0d/%0d/%0d/%0d", got_event[k][EV_WRITTEN], got_event[k][EV_FOUND],
               got_event[k][EV_FULL], got_event[k][EV_WINDOW], got_event[k][EV_BUS]);
      end
      $write("\n");
    end
  endtask

  task automatic consume_all();
    for (int k = 0; k < NUM_STREAMS; k++) consume_on[k] = 1'b0;
    for (int k = 0; k < NUM_STREAMS; k++) mconsume_on[k] = 1'b0;
    repeat (4) @(posedge clk);
    for (int k = 0; k < NUM_STREAMS; k++) begin
      consume_all_req[k] = 3;
      wait (consume_all_req[k] == 1);
      consume_all_req[k] = 0;
      if (msize_cfg[k] != 0) begin
        mconsume_all_req[k] = 3;
        wait (mconsume_all_req[k] == 1);
        mconsume_all_req[k] = 0;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_idle();
    int t = 0;
    while (!idle) begin
      @(posedge clk);
      t++;
      if (t > 2000) fail("writer not idle after draining");
    end
  endtask

  task automatic run_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  // With entries on, the match ring of stream k sits 64 KB below its record ring, with
  // an odd slot offset, and the window starts at the match ring
  function automatic logic [ADDR_W-1:0] match_below(input int k, input logic [ADDR_W-1:0] base,
                                                    input int m);
    mbase_cfg[k] = base - 40'h1_0000 + ADDR_W'(16 * (3 * k + 1));
    msize_cfg[k] = m;
    return mbase_cfg[k];
  endfunction

  function automatic logic [ADDR_W-1:0] window_low(input int k, input logic [ADDR_W-1:0] base);
    return (msize_cfg[k] != 0) ? mbase_cfg[k] : base;
  endfunction

  task automatic entries_start(input int k);
    entry_on[k] = (msize_cfg[k] != 0);
    mconsume_on[k] = (msize_cfg[k] != 0);
  endtask

  // Frame done of every stream's current frame, once its records are drained
  task automatic frame_done_now();
    for (int k = 0; k < NUM_STREAMS; k++) done_force.push_back(k);
    wait (done_force.size() == 0);
    repeat (4) @(posedge clk);
  endtask

  // Entries forced onto one stream, whatever the room, and their ends awaited
  task automatic offer_entries(input int k, input int count);
    bit keep = entry_keep_room[k];
    entry_keep_room[k] = 1'b0;
    repeat (count) entry_force.push_back(k);
    wait (entry_force.size() == 0);
    wait (entry_inflight[k] == 0);
    repeat (4) @(posedge clk);
    entry_keep_room[k] = keep;
  endtask

  function automatic int entry_bursts_pending();
    int count = 0;
    for (int k = 0; k < NUM_STREAMS; k++) count += entry_aw[k].size();
    foreach (aw_q[i]) if (aw_q[i].entry >= 0) count++;
    foreach (b_q[i]) if (b_q[i].entry >= 0) count++;
    return count;
  endfunction

  task automatic entry_model_reset();
    entry_force.delete();
    for (int k = 0; k < NUM_STREAMS; k++) begin
      entry_aw[k].delete();
      entry_pending[k].delete();
      match_content[k].delete();
      ref_malloc[k] = 0;
      ref_mslot[k] = 0;
      ref_mprod[k] = 0;
      ref_mring_epoch[k] = 0;
      mcons_model[k] = 0;
      entry_halted[k] = 1'b0;
      entry_inflight[k] = 0;
      entry_out_error[k] = 0;
      out_error_both[k] = 0;
      mconsume_all_req[k] = 0;
      mconsume_max[k] = 1 << 16;
      for (int ev = 0; ev < 5; ev++) begin
        got_event[k][ev] = 0;
        ref_event[k][ev] = 0;
      end
    end
  endtask

  task automatic test_random();
    logic [ADDR_W-1:0] base[NUM_STREAMS];
    int n[NUM_STREAMS];
    base[0] = 40'h1_0000_0F40;
    n[0] = 37;
    base[1] = 40'h2_0000_0000;
    n[1] = 64;
    base[2] = 40'h3_0000_0FF0;
    n[2] = 100;
    base[3] = 40'h4_0000_0E10;
    n[3] = 13;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      switch_output(k, base[k], n[k], base[k], base[k] + ADDR_W'(n[k] * REC_BYTES), urand(1, 4));
    end

    // Open traffic
    for (int k = 0; k < NUM_STREAMS; k++) begin
      dispatch_on[k] = 1'b1;
      consume_on[k]  = 1'b1;
    end
    run_cycles(20000);
    drain_all();
    consume_all();
    check_counts("open traffic");

    // A bus error on stream 1 halts it until re-armed
    err_lo[1] = base[1] + ADDR_W'(20 * REC_BYTES);
    err_hi[1] = err_lo[1] + 16;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      dispatch_on[k] = 1'b1;
      consume_on[k]  = 1'b1;
    end
    run_cycles(15000);
    drain_all();
    consume_all();
    check_counts("bus error");
    if (!ref_halted[1]) fail("the bus error case did not hit the error range");
    err_lo[1] = '1;
    err_hi[1] = '1;
    switch_output(1, base[1], n[1], base[1], base[1] + ADDR_W'(n[1] * REC_BYTES), 2);

    // Stream 3 loses the upper part of its window, then stream 0 moves its ring
    switch_output(3, base[3], n[3], base[3], base[3] + ADDR_W'(7 * REC_BYTES), 3);
    for (int k = 0; k < NUM_STREAMS; k++) begin
      dispatch_on[k] = 1'b1;
      consume_on[k]  = 1'b1;
    end
    run_cycles(10000);
    consume_on[0]  = 1'b0;
    dispatch_on[0] = 1'b0;
    wait (in_flight[0] == 0);
    consume_all();
    consume_on[0] = 1'b1;
    for (int k = 1; k < NUM_STREAMS; k++) consume_on[k] = 1'b1;
    switch_output(0, 40'h5_0000_0FB0, 29, 40'h5_0000_0000, 40'h5_1000_0000, 1);
    dispatch_on[0] = 1'b1;
    run_cycles(10000);
    drain_all();
    consume_all();
    check_counts("window");
    if (ref_window[3] == 0) fail("no window violation was produced");
  endtask

  // Records and entries on every stream, with a bus error on a record while entries of
  // its stream wait, and window drops of entries
  task automatic test_entry();
    logic [ADDR_W-1:0] base[NUM_STREAMS];
    int n[NUM_STREAMS];
    base[0] = 40'h1_0000_0F40;
    n[0] = 37;
    base[1] = 40'h2_0000_0000;
    n[1] = 64;
    base[2] = 40'h3_0000_0FF0;
    n[2] = 100;
    base[3] = 40'h4_0000_0E10;
    n[3] = 13;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      void'(match_below(k, base[k], 11 + 9 * k));
      switch_output(k, base[k], n[k], window_low(k, base[k]), base[k] + ADDR_W'(n[k] * REC_BYTES),
                    urand(1, 4));
    end

    // Open traffic
    for (int k = 0; k < NUM_STREAMS; k++) begin
      dispatch_on[k] = 1'b1;
      consume_on[k]  = 1'b1;
      entries_start(k);
    end
    run_cycles(20000);
    drain_all();
    consume_all();
    check_counts("open traffic");
    frame_done_now();

    // A record of stream 1 gets an error response while its entries keep coming
    err_lo[1] = base[1] + ADDR_W'(20 * REC_BYTES);
    err_hi[1] = err_lo[1] + 16;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      dispatch_on[k] = 1'b1;
      consume_on[k]  = 1'b1;
      entries_start(k);
    end
    run_cycles(15000);
    drain_all();
    consume_all();
    check_counts("record bus error");
    if (!ref_halted[1] || got_event[1][EV_BUS] == 0) fail("no entry met the halted stream");
    err_lo[1] = '1;
    err_hi[1] = '1;
    switch_output(1, base[1], n[1], window_low(1, base[1]), base[1] + ADDR_W'(n[1] * REC_BYTES), 2);

    // Stream 3's window loses the first slots of its match ring
    switch_output(3, base[3], n[3], mbase_cfg[3] + 40'h30, base[3] + ADDR_W'(n[3] * REC_BYTES), 3);
    for (int k = 0; k < NUM_STREAMS; k++) begin
      dispatch_on[k] = 1'b1;
      consume_on[k]  = 1'b1;
      entries_start(k);
    end
    run_cycles(10000);
    drain_all();
    consume_all();
    check_counts("entry window");
    frame_done_now();
    if (got_event[3][EV_WINDOW] == 0) fail("no entry window violation was produced");
  endtask

  // A match ring that software stops reading fills, and later entries are dropped until
  // it is read again
  task automatic test_entry_full();
    logic [ADDR_W-1:0] base[NUM_STREAMS];
    int n[NUM_STREAMS];
    int m = 8;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      base[k] = 40'h7_0000_0000 + ADDR_W'(k) * 40'h100_0000;
      n[k] = 30;
      void'(match_below(k, base[k], (k == 0) ? m : 16));
      switch_output(k, base[k], n[k], window_low(k, base[k]), base[k] + ADDR_W'(n[k] * REC_BYTES),
                    1);
    end
    for (int k = 0; k < NUM_STREAMS; k++) begin
      dispatch_on[k] = 1'b1;
      consume_on[k]  = 1'b1;
      if (k != 0) entries_start(k);
    end
    run_cycles(2000);

    // Four entries, then seven more: four fit and three are dropped
    offer_entries(0, m - 4);
    offer_entries(0, 7);
    run_cycles(4);
    if (!mring.full[0] || int'(mring.fill[0]) != m) begin
      fail($sformatf("match ring fill %0d full %0d after it filled", mring.fill[0], mring.full[0]));
    end
    if (got_event[0][EV_FULL] != 3) fail($sformatf("%0d entries dropped as full", got_event[0][EV_FULL]));

    // Read back, and the ring takes entries again
    mconsume_all_req[0] = 3;
    wait (mconsume_all_req[0] == 1);
    mconsume_all_req[0] = 0;
    run_cycles(4);
    if (mring.full[0] || mring.fill[0] != 0) fail("match ring not empty after it was read");
    offer_entries(0, 5);
    run_cycles(2000);
    drain_all();
    consume_all();
    check_counts("full match ring");
    frame_done_now();
  endtask

  // An error response to an entry halts the stream: later entries and records are
  // dropped until the stream is switched, and the match producer stays at the failed entry
  task automatic test_entry_error();
    logic [ADDR_W-1:0] base[NUM_STREAMS];
    int n[NUM_STREAMS];
    int fail_index;
    int fail_slot;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      base[k] = 40'h9_0000_0FC0 + ADDR_W'(k) * 40'h100_0000;
      n[k] = 25 + k;
      void'(match_below(k, base[k], 10 + 2 * k));
      switch_output(k, base[k], n[k], window_low(k, base[k]), base[k] + ADDR_W'(n[k] * REC_BYTES),
                    k + 1);
      dispatch_on[k] = 1'b1;
      consume_on[k]  = 1'b1;
      entries_start(k);
    end
    run_cycles(5000);

    // Stream 1's records stop, its match ring is read empty, and its fourth entry from
    // here fails
    dispatch_on[1] = 1'b0;
    entry_on[1] = 1'b0;
    mconsume_on[1] = 1'b0;
    wait (in_flight[1] == 0 && entry_inflight[1] == 0);
    repeat (4) @(posedge clk);
    mconsume_all_req[1] = 3;
    wait (mconsume_all_req[1] == 1);
    mconsume_all_req[1] = 0;
    repeat (4) @(posedge clk);
    fail_index = (ref_mprod[1] + 3) % (2 * msize(1));
    fail_slot = (fail_index >= msize(1)) ? fail_index - msize(1) : fail_index;
    err_lo[1] = mbase_cfg[1] + ADDR_W'(16 * fail_slot);
    err_hi[1] = err_lo[1] + 16;
    offer_entries(1, 12);
    if (!entry_halted[1] || int'(mring.prod_idx[1]) != fail_index) begin
      fail($sformatf("match producer %0d after the failed entry at %0d", mring.prod_idx[1], fail_index));
    end

    // Records of the halted stream are dropped as bus errors too
    dispatch_on[1] = 1'b1;
    run_cycles(3000);
    drain_all();
    consume_all();
    check_counts("entry bus error");
    if (got_bus_error[1] == 0 || got_event[1][EV_BUS] < 9) fail("halt by an entry error not seen");

    // Re-armed with the same rings, both go on from their producer indices
    err_lo[1] = '1;
    err_hi[1] = '1;
    switch_output(1, base[1], n[1], window_low(1, base[1]), base[1] + ADDR_W'(n[1] * REC_BYTES), 2);
    for (int k = 0; k < NUM_STREAMS; k++) begin
      dispatch_on[k] = 1'b1;
      consume_on[k]  = 1'b1;
      entries_start(k);
    end
    run_cycles(5000);
    drain_all();
    consume_all();
    check_counts("after re-arm");
    frame_done_now();
  endtask

  // The match ring keeps its indices over a re-arm with the same ring and restarts when it
  // moves, while the record ring of the stream stays
  task automatic test_entry_switch();
    logic [ADDR_W-1:0] base = 40'h8_4000_0000;
    logic [ADDR_W-1:0] mbase;
    int n = 200;
    int m = 40;
    int p;
    mbase = match_below(2, base, m);
    switch_output(2, base, n, mbase, base + ADDR_W'(n * REC_BYTES), 1);
    dispatch_on[2] = 1'b1;
    consume_on[2] = 1'b1;

    // 30 entries, 25 consumed, then the same rings are re-armed
    offer_entries(2, 30);
    mconsume_max[2] = 25;
    mconsume_all_req[2] = 3;
    wait (mconsume_all_req[2] == 1);
    mconsume_all_req[2] = 0;
    mconsume_max[2] = 1 << 16;
    run_cycles(4);
    p = int'(mring.prod_idx[2]);
    switch_output(2, base, n, mbase, base + ADDR_W'(n * REC_BYTES), 1);
    run_cycles(4);
    if (int'(mring.prod_idx[2]) != p || mring.cons_idx[2] != 16'd25 || mring.fill[2] != 5) begin
      fail($sformatf("same match ring re-armed: producer %0d consumer %0d fill %0d",
                     mring.prod_idx[2], mring.cons_idx[2], mring.fill[2]));
    end

    // Entries wrap the ring, all read
    for (int i = 0; i < 2; i++) begin
      offer_entries(2, 30);
      mconsume_all_req[2] = 3;
      wait (mconsume_all_req[2] == 1);
      mconsume_all_req[2] = 0;
    end
    check_counts("same match ring");

    // Ten unread, then only the match ring moves. A consumer write of the old epoch in the
    // cycle of the switch and another after it are both ignored.
    offer_entries(2, 10);
    dispatch_on[2] = 1'b0;
    wait (in_flight[2] == 0);
    repeat (4) @(posedge clk);
    begin
      logic [EPOCH_W-1:0] old_epoch = mring.ring_epoch[2];
      logic [EPOCH_W-1:0] old_ring_epoch = ring_epoch[2];
      logic [ADDR_W-1:0] old_mbase = mbase;
      int first = int'(mring.cons_idx[2]);
      int bank = 1 - int'(out_epoch[2][0]);
      mbase = match_below(2, base + 40'h20_0000, 24);
      set_stream(2, bank, base, n, base - 40'h10_0000, base + 40'h20_0000, 1);
      @(negedge clk);
      mcons_wr[2] = 1'b1;
      mcons_idx[2] = 16'd3;
      mcons_epoch[2] = old_epoch;
      out_epoch[2] = out_epoch[2] + 1'b1;
      @(negedge clk);
      mcons_wr[2] = 1'b0;
      for (int i = 0; i < 10; i++) check_entry_at(2, old_mbase, m, (first + i) % (2 * m));
      if (match_content[2].size() != 0) fail("old match ring has entries beyond its producer");
      ref_malloc[2] = 0;
      ref_mslot[2] = 0;
      ref_mprod[2] = 0;
      mcons_model[2] = 0;
      ref_mring_epoch[2] = ref_mring_epoch[2] + 1;
      frame_tag[2] = frame_tag[2] + 1'b1;
      run_cycles(3);
      if (mring.prod_idx[2] != 0 || mring.cons_idx[2] != 0 || mring.ring_epoch[2] != old_epoch + 1'b1
          || ring_epoch[2] != old_ring_epoch || int'(prod_idx[2]) != ref_alloc[2]) begin
        fail($sformatf("moved match ring: producer %0d consumer %0d epoch %0d, record ring epoch %0d producer %0d",
                       mring.prod_idx[2], mring.cons_idx[2], mring.ring_epoch[2], ring_epoch[2],
                       prod_idx[2]));
      end
      @(negedge clk);
      mcons_wr[2] = 1'b1;
      mcons_idx[2] = 16'd5;
      mcons_epoch[2] = old_epoch;
      @(negedge clk);
      mcons_wr[2] = 1'b0;
      run_cycles(3);
      if (mring.cons_idx[2] != 0) fail("stale match consumer write taken after the ring moved");
    end
    dispatch_on[2] = 1'b1;
    offer_entries(2, 30);
    run_cycles(10);
    if (mring.fill[2] != 24 || !mring.full[2]) begin
      fail($sformatf("moved match ring fill %0d full %0d", mring.fill[2], mring.full[2]));
    end
    drain_all();
    consume_all();
    check_counts("moved match ring");
    frame_done_now();
  endtask

  // Two streams and one engine, as in the layout build
  task automatic test_small();
    logic [ADDR_W-1:0] base[2];
    int n[2];
    base[0] = 40'h1_0000_0F40;
    n[0] = 31;
    base[1] = 40'h2_0000_0FA0;
    n[1] = 45;
    for (int k = 0; k < 2; k++) begin
      if (entry_pct > 0) void'(match_below(k, base[k], 9 + 4 * k));
      switch_output(k, base[k], n[k], window_low(k, base[k]), base[k] + ADDR_W'(n[k] * REC_BYTES),
                    k + 1);
      dispatch_on[k] = 1'b1;
      consume_on[k]  = 1'b1;
      entries_start(k);
    end
    run_cycles(15000);
    drain_all();
    consume_all();
    check_counts("open traffic");

    err_lo[1] = base[1] + ADDR_W'(10 * REC_BYTES);
    err_hi[1] = err_lo[1] + 16;
    switch_output(0, base[0], n[0], window_low(0, base[0]), base[0] + ADDR_W'(20 * REC_BYTES), 1);
    for (int k = 0; k < 2; k++) begin
      dispatch_on[k] = 1'b1;
      consume_on[k]  = 1'b1;
      entries_start(k);
    end
    run_cycles(15000);
    drain_all();
    consume_all();
    check_counts("errors");
    if (!ref_halted[1] || ref_window[0] == 0) fail("no bus error or no window violation");
  endtask

  // Reset in the middle of bursts, with the memory reset alongside, and new settings and a
  // record beat in the first cycle after reset
  task automatic test_reset();
    logic [ADDR_W-1:0] base[NUM_STREAMS];
    int n[NUM_STREAMS];
    for (int k = 0; k < NUM_STREAMS; k++) begin
      base[k] = 40'h1_0000_0F00 + ADDR_W'(k) * 40'h1_0000_0000;
      n[k] = 20 + 7 * k;
      if (entry_pct > 0) void'(match_below(k, base[k], 12 + 5 * k));
      switch_output(k, base[k], n[k], window_low(k, base[k]), base[k] + ADDR_W'(n[k] * REC_BYTES),
                    k + 1);
      dispatch_on[k] = 1'b1;
      consume_on[k]  = 1'b1;
      entries_start(k);
    end
    run_cycles(3000);
    while (!(wvalid && outstanding_bursts > 2 && (entry_pct == 0 || entry_bursts_pending() > 0)))
      @(negedge clk);
    $display("cycle %0d: reset with %0d bursts outstanding", cycle, outstanding_bursts);
    rst_n = 1'b0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      dispatch_on[k] = 1'b0;
      consume_on[k]  = 1'b0;
      entry_on[k] = 1'b0;
      mconsume_on[k] = 1'b0;
    end
    repeat (3) @(negedge clk);
    if (awvalid || wvalid || bready || mentry.ready) fail("handshake signal high in reset");
    entry_model_reset();

    // Models back to their reset state
    for (int e = 0; e < NUM_ENGINES; e++) begin
      engine_queue[e].delete();
      for (int s = 0; s < CREDITS_PER_ENGINE; s++) slot_busy[e][s] = 1'b0;
    end
    for (int k = 0; k < NUM_STREAMS; k++) begin
      in_flight[k]  = 0;
      ref_alloc[k]  = 0;
      ref_slot[k]   = 0;
      ref_halted[k] = 1'b0;
      ring_content[k].delete();
      got_emitted[k] = 0;
      got_window[k] = 0;
      got_bus_error[k] = 0;
      got_out_error[k] = 0;
      ref_emitted[k] = 0;
      ref_window[k] = 0;
      ref_bus_error[k] = 0;
      consume_all_req[k] = 0;
    end
    cfg = '0;
    out_epoch = '0;

    // The new settings take effect as reset ends and a record starts in the next cycle
    for (int k = 0; k < NUM_STREAMS; k++) begin
      base[k] = base[k] + 40'h10_0000;
      if (entry_pct > 0) void'(match_below(k, base[k], 12 + 5 * k));
      set_stream(k, 1, base[k], n[k], window_low(k, base[k]), base[k] + ADDR_W'(n[k] * REC_BYTES),
                 2);
      out_epoch[k] = 2'd1;
      ref_ring_epoch[k] = 1;
      ref_mring_epoch[k] = (msize_cfg[k] != 0) ? 1 : 0;
      frame_tag[k] = frame_tag[k] + 1'b1;
    end
    for (int k = 0; k < NUM_ENGINES; k++) dispatch_one(k);

    // An entry waits on the port as reset ends
    if (entry_pct > 0) begin
      ent_stream = STREAM_W'(NUM_STREAMS - 1);
      ent_data = new_entry(NUM_STREAMS - 1);
      ent_valid = 1'b1;
      entry_inflight[NUM_STREAMS-1]++;
    end
    rst_n = 1'b1;
    @(posedge clk);
    #0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      dispatch_on[k] = 1'b1;
      consume_on[k]  = 1'b1;
      entries_start(k);
    end
    run_cycles(8000);
    drain_all();
    consume_all();
    check_counts("after reset");
  endtask

  // With HALT set, a record that finds its ring full is dropped so that the writer drains
  task automatic test_halt();
    logic [ADDR_W-1:0] base = 40'h6_0000_0000;
    int n = 13;
    int t = 0;
    switch_output(0, base, n, base, base + ADDR_W'(n * REC_BYTES), 1);
    consume_on[0]  = 1'b0;
    dispatch_pct   = 100;
    dispatch_on[0] = 1'b1;
    wait (credit.ring_fill[0] == n);
    dispatch_on[0] = 1'b0;
    run_cycles(20);

    // One record more than the ring holds, as only a consumer index moved back can cause
    @(negedge clk);
    ring_full_expected[0] = 1;
    overcommit[0] = 1'b1;
    dispatch_one(0);
    run_cycles(500);
    if (in_flight[0] != 1 || idle) fail("record over a full ring was not held back");
    @(negedge clk);
    halt = 1'b1;
    while (!idle) begin
      @(posedge clk);
      t++;
      if (t > 200) fail("writer not idle under HALT");
    end
    if (in_flight[0] != 0 || got_ring_full[0] != 1) fail("record over a full ring not dropped");
    @(negedge clk);
    halt = 1'b0;
    overcommit[0] = 1'b0;
    consume_all();
    check_counts("halt");
  endtask

  // Stream 0's matcher stops popping, so its 16 pending places fill and its later records
  // wait in the writer while stream 1 goes on. Under HALT the waiting records are dropped
  // as RING_FULL and the writer drains. Afterwards the places free and stream 0 goes on.
  task automatic test_match_halt();
    logic [ADDR_W-1:0] base[2];
    int n = 100;
    int waiting = 2 * NUM_ENGINES;
    int emitted_before;
    int t = 0;
    base[0] = 40'h6_0000_0F80;
    base[1] = 40'h6_1000_0000;
    for (int k = 0; k < 2; k++) begin
      switch_output(k, base[k], n, base[k], base[k] + ADDR_W'(n * REC_BYTES), 2);
      consume_on[k] = 1'b1;
    end
    dispatch_pct = 100;

    // 16 records take every place and the next ones wait
    hold_until[0] = NEVER;
    ref_places_left[0] = MATCH_PLACES;
    dispatch_on[0] = 1'b1;
    wait (next_id == MATCH_PLACES + waiting);
    dispatch_on[0] = 1'b0;
    run_cycles(2000);
    if (in_flight[0] != waiting || got_emitted[0] != MATCH_PLACES || got_ring_full[0] != 0
        || match_room[0] || idle) begin
      fail($sformatf("stream 0 without places: %0d in flight, %0d emitted, %0d ring full, room %0d",
                     in_flight[0], got_emitted[0], got_ring_full[0], match_room[0]));
    end

    // Stream 1 is not held up
    emitted_before = got_emitted[1];
    dispatch_on[1] = 1'b1;
    run_cycles(3000);
    dispatch_on[1] = 1'b0;
    wait (in_flight[1] == 0);
    run_cycles(10);
    if (got_emitted[1] - emitted_before < 50 || in_flight[0] != waiting) begin
      fail($sformatf("stream 1 emitted %0d while stream 0 waited, stream 0 in flight %0d",
                     got_emitted[1] - emitted_before, in_flight[0]));
    end

    // HALT drops the waiting records
    @(negedge clk);
    halt = 1'b1;
    while (!idle) begin
      @(posedge clk);
      t++;
      if (t > 300) fail("writer not idle under HALT with records waiting for pending places");
    end
    if (in_flight[0] != 0 || got_ring_full[0] != waiting) begin
      fail($sformatf("under HALT %0d records dropped as ring full, %0d still in flight",
                     got_ring_full[0], in_flight[0]));
    end
    @(negedge clk);
    halt = 1'b0;
    consume_all();
    check_counts("halt without places");

    // The matcher pops again
    hold_until[0] = 0;
    ref_places_left[0] = -1;
    consume_on[0] = 1'b1;
    dispatch_pct = 10;
    dispatch_on[0] = 1'b1;
    run_cycles(3000);
    drain_all();
    consume_all();
    check_counts("places free again");
  endtask

  // Re-arm at the end of a frame, with the old frame's last records still unread
  task automatic test_switch();
    logic [ADDR_W-1:0] base = 40'h8_4000_0000;
    int n = 600;
    int target;
    switch_output(2, base, n, base, base + ADDR_W'(n * REC_BYTES), 1);
    consume_on[2] = 1'b0;

    // 500 records, all consumed
    dispatch_pct = 100;
    target = 500;
    dispatch_on[2] = 1'b1;
    wait (next_id == target);
    dispatch_on[2] = 1'b0;
    wait (in_flight[2] == 0);
    run_cycles(10);
    consume_all();
    if (cons_idx[2] != 500) fail($sformatf("consumer %0d after 500 records", cons_idx[2]));

    // 40 more, unread, then the same ring is re-armed
    dispatch_on[2] = 1'b1;
    wait (next_id == target + 40);
    dispatch_on[2] = 1'b0;
    wait (in_flight[2] == 0);
    run_cycles(10);
    if (prod_idx[2] != 540) fail($sformatf("producer %0d after 540 records", prod_idx[2]));
    switch_output(2, base, n, base, base + ADDR_W'(n * REC_BYTES), 1);
    run_cycles(4);
    if (prod_idx[2] != 540 || cons_idx[2] != 500 || credit.ring_fill[2] != 40) begin
      fail($sformatf(
           "same ring re-armed: producer %0d consumer %0d fill %0d",
           prod_idx[2],
           cons_idx[2],
           credit.ring_fill[2]
           ));
    end

    // New records follow at 540, and the 40 unread ones are intact
    dispatch_on[2] = 1'b1;
    wait (next_id == target + 60);
    dispatch_on[2] = 1'b0;
    wait (in_flight[2] == 0);
    run_cycles(10);
    consume_all();
    if (cons_idx[2] != 560) fail($sformatf("consumer %0d after 560 records", cons_idx[2]));
    check_counts("same ring");

    // 40 unread again, then the ring moves. A consumer write of the old epoch lands in
    // the cycle of the switch and another one after it: both must be ignored.
    dispatch_on[2] = 1'b1;
    wait (next_id == target + 100);
    dispatch_on[2] = 1'b0;
    wait (in_flight[2] == 0);
    run_cycles(10);
    begin
      logic [EPOCH_W-1:0] old_epoch = ring_epoch[2];
      int bank = 1 - int'(out_epoch[2][0]);
      set_stream(2, bank, base + 40'h10_0000, 50, base, base + 40'h20_0000, 1);
      @(negedge clk);
      man_wr[2] = 1'b1;
      man_idx[2] = 16'd570;
      man_epoch[2] = old_epoch;
      out_epoch[2] = out_epoch[2] + 1'b1;
      @(negedge clk);
      man_wr[2] = 1'b0;
      ref_alloc[2] = 0;
      ref_slot[2] = 0;
      // The old ring's 40 unread records stay where they were
      for (int i = 560; i < 600; i++) check_at(2, base, n, i);
      if (ring_content[2].size() != 0) fail("old ring has records beyond its producer index");
      ref_ring_epoch[2] = ref_ring_epoch[2] + 1;
      ref_halted[2] = 1'b0;
      run_cycles(3);
      if (prod_idx[2] != 0 || cons_idx[2] != 0 || ring_epoch[2] != old_epoch + 1'b1) begin
        fail($sformatf(
             "moved ring: producer %0d consumer %0d epoch %0d",
             prod_idx[2],
             cons_idx[2],
             ring_epoch[2]
             ));
      end
      @(negedge clk);
      man_wr[2] = 1'b1;
      man_idx[2] = 16'd600;
      man_epoch[2] = old_epoch;
      @(negedge clk);
      man_wr[2] = 1'b0;
      run_cycles(3);
      if (cons_idx[2] != 0) fail("stale consumer write taken after the ring moved");
    end
    dispatch_on[2] = 1'b1;
    wait (next_id == target + 110);
    dispatch_on[2] = 1'b0;
    wait (in_flight[2] == 0);
    run_cycles(10);
    if (credit.ring_fill[2] != 10)
      fail($sformatf("fill %0d of the moved ring", credit.ring_fill[2]));
    consume_all();
    check_counts("moved ring");
  endtask

  // Five output switches of stream 1. The first places ring A, the next three keep it and
  // the fifth moves both rings, which brings the 2-bit output epoch back to the one that
  // placed A. The new rings must still get epochs that differ from A's.
  task automatic test_ring_epoch();
    logic [ADDR_W-1:0] base = 40'h6_0000_0000;
    logic [ADDR_W-1:0] moved = 40'h6_0010_0000;
    logic [ADDR_W-1:0] mbase;
    logic [EPOCH_W-1:0] placed_out_epoch;
    logic [EPOCH_W-1:0] epoch_a;
    logic [EPOCH_W-1:0] match_epoch_a;
    int n = 40;
    int m = 16;
    dispatch_pct = 100;

    // Ring A takes 12 records and 5 entries, all read
    mbase = match_below(1, base, m);
    switch_output(1, base, n, mbase, base + ADDR_W'(n * REC_BYTES), 1);
    run_cycles(3);
    placed_out_epoch = out_epoch[1];
    epoch_a = ring_epoch[1];
    match_epoch_a = mring.ring_epoch[1];
    dispatch_on[1] = 1'b1;
    wait (next_id == 12);
    dispatch_on[1] = 1'b0;
    wait (in_flight[1] == 0);
    offer_entries(1, 5);
    run_cycles(10);
    consume_all();
    if (cons_idx[1] != 12 || mring.cons_idx[1] != 5) begin
      fail($sformatf("ring A consumer %0d, match consumer %0d", cons_idx[1], mring.cons_idx[1]));
    end
    check_counts("ring A");

    // Arms 2 to 4 keep both rings
    for (int arm = 2; arm <= 4; arm++) begin
      switch_output(1, base, n, mbase, base + ADDR_W'(n * REC_BYTES), 1);
      run_cycles(3);
      if (ring_epoch[1] != epoch_a || mring.ring_epoch[1] != match_epoch_a
          || cons_idx[1] != 12 || mring.cons_idx[1] != 5) begin
        fail($sformatf("arm %0d kept the rings but shows ring epochs %0d/%0d, consumers %0d/%0d",
                       arm, ring_epoch[1], mring.ring_epoch[1], cons_idx[1], mring.cons_idx[1]));
      end
    end

    // Arm 5 moves both rings
    mbase = match_below(1, moved, m);
    switch_output(1, moved, n, mbase, moved + ADDR_W'(n * REC_BYTES), 1);
    run_cycles(3);
    if (out_epoch[1] != placed_out_epoch) fail("output epoch not back at the one of ring A");
    if (ring_epoch[1] == epoch_a) begin
      fail($sformatf("ring B has ring epoch %0d, the same as ring A", ring_epoch[1]));
    end
    if (mring.ring_epoch[1] == match_epoch_a) begin
      fail($sformatf("match ring B has ring epoch %0d, the same as match ring A",
                     mring.ring_epoch[1]));
    end

    // Consumer writes of A's epochs after the move are dropped
    @(negedge clk);
    man_wr[1] = 1'b1;
    man_idx[1] = 16'd12;
    man_epoch[1] = epoch_a;
    mcons_wr[1] = 1'b1;
    mcons_idx[1] = 16'd5;
    mcons_epoch[1] = match_epoch_a;
    @(negedge clk);
    man_wr[1] = 1'b0;
    mcons_wr[1] = 1'b0;
    run_cycles(3);
    if (cons_idx[1] != 0) begin
      fail($sformatf("consumer write of ring A's epoch taken by ring B, consumer %0d",
                     cons_idx[1]));
    end
    if (mring.cons_idx[1] != 0) begin
      fail($sformatf("consumer write of match ring A's epoch taken by match ring B, consumer %0d",
                     mring.cons_idx[1]));
    end

    // Ring B fills from 0
    dispatch_on[1] = 1'b1;
    wait (next_id == 22);
    dispatch_on[1] = 1'b0;
    wait (in_flight[1] == 0);
    offer_entries(1, 5);
    run_cycles(10);
    if (credit.ring_fill[1] != 10 || mring.fill[1] != 5) begin
      fail($sformatf("ring B fill %0d, match ring B fill %0d", credit.ring_fill[1],
                     mring.fill[1]));
    end
    consume_all();
    check_counts("ring B");
  endtask

  // A record's last beat and the abort of the next point of the same engine in one cycle.
  // The writer never sees the abort, only a slot that stays empty and may be refilled in the
  // next cycle, while the records ahead of it wait for the W channel.
  task automatic wait_engine(input int e, input int slots, input int k[3]);
    int free_slots;
    do begin
      @(negedge clk);
      free_slots = 0;
      for (int s = 0; s < CREDITS_PER_ENGINE; s++) if (!slot_busy[e][s]) free_slots++;
    end while (engine_queue[e].size() != 0 || eng_beat[e] != 0 || free_slots < slots ||
               int'(credit.ring_fill[k[0]]) + in_flight[k[0]] + 3 > ring_n(k[0]) ||
               int'(credit.ring_fill[k[1]]) + in_flight[k[1]] + 3 > ring_n(k[1]) ||
               int'(credit.ring_fill[k[2]]) + in_flight[k[2]] + 3 > ring_n(k[2]));
  endtask

  task automatic test_abort();
    logic [ADDR_W-1:0] base[NUM_STREAMS];
    int n[NUM_STREAMS];
    int abort_beat[6] = '{8, 8, 7, 8, 0, 8};
    int rounds = 48;
    int expect_last_beat = 0;
    int start_idx;
    base[0] = 40'h1_0000_0F40;
    n[0] = 37;
    base[1] = 40'h2_0000_0000;
    n[1] = 64;
    base[2] = 40'h3_0000_0FF0;
    n[2] = 100;
    base[3] = 40'h4_0000_0E10;
    n[3] = 13;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      switch_output(k, base[k], n[k], base[k], base[k] + ADDR_W'(n[k] * REC_BYTES), k + 1);
      consume_on[k] = 1'b1;
    end
    beat_gap_pct = 0;

    // Two records and a lost point per round, the lost point of the same stream as the
    // records or of another. Odd rounds abort a second point in the next cycle.
    for (int r = 0; r < rounds; r++) begin
      int e = r % NUM_ENGINES;
      int k[3];
      int beat = abort_beat[r%6];
      k[0] = r % NUM_STREAMS;
      k[1] = ((r / 2) % 2 == 0) ? k[0] : (k[0] + 1 + r / 8) % NUM_STREAMS;
      k[2] = (r + 2) % NUM_STREAMS;
      w_stall_pct = (r % 4 < 2) ? 90 : 20;
      wait_engine(e, (r % 2 == 1) ? 4 : 3, k);
      dispatch_one(k[0], e);
      dispatch_one(k[0], e);
      dispatch_one(k[1], e, beat, (r % 3 == 2) ? -1 : k[2]);
      if (r % 2 == 1) dispatch_one(k[2], e, REC_BEATS, k[1]);
      if (beat == REC_BEATS - 1) expect_last_beat++;
    end
    drain_all();
    consume_all();
    check_counts("aborts");

    // Stream 3 fills its ring to the last record, with the lost point counted as in flight
    // until it is aborted and its refill then taking the last place
    start_idx = int'(prod_idx[3]);
    @(negedge clk);
    for (int i = 0; i < n[3] - 2; i++) dispatch_one(3, i % NUM_ENGINES);
    wait (in_flight[3] == 0);
    @(negedge clk);
    dispatch_one(3, 0);
    dispatch_one(3, 0, REC_BEATS - 1, 3);
    expect_last_beat++;
    wait (in_flight[3] == 0);
    run_cycles(10);
    if (int'(credit.ring_fill[3]) != n[3] || int'(prod_idx[3]) != (start_idx + n[3]) % (2 * n[3]))
    begin
      fail($sformatf("stream 3 fill %0d producer %0d, expected %0d after %0d",
                     credit.ring_fill[3], prod_idx[3], n[3], start_idx));
    end
    consume_all();
    check_counts("ring limit");

    $display("aborts %0d, %0d on a last beat, %0d slots refilled at once, releases %0d",
             aborts, aborts_on_last_beat, refills_same_slot, releases);
    if (releases != next_id - aborts) begin
      fail($sformatf("%0d releases for %0d records", releases, next_id - aborts));
    end
    if (aborts_on_last_beat < expect_last_beat || refills_same_slot == 0) begin
      fail("aborts did not meet the last beats as planned");
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("aw_stall=%d", aw_stall_pct)) aw_stall_pct = 30;
    if (!$value$plusargs("w_stall=%d", w_stall_pct)) w_stall_pct = 30;
    if (!$value$plusargs("b_latency=%d", b_latency_max)) b_latency_max = 300;
    if (!$value$plusargs("beat_gap=%d", beat_gap_pct)) beat_gap_pct = 20;
    if (!$value$plusargs("dispatch=%d", dispatch_pct)) dispatch_pct = 10;
    if (!$value$plusargs("abort=%d", abort_pct)) abort_pct = 0;
    if (!$value$plusargs("entries=%d", entry_pct)) entry_pct = 0;
    if (!$value$plusargs("frame_done=%d", done_pct)) done_pct = 0;
    if (!$value$plusargs("match_pop=%d", pop_delay_max)) pop_delay_max = 8;
    if (!$value$plusargs("room_hold=%d", room_hold_pm)) room_hold_pm = 0;
    place_rng = 32'h6A09_E667 ^ seed;
    issues = 0;
    room_waits = 0;
    room_holds = 0;
    entry_rng = 32'h9E37_79B9 ^ seed;
    next_entry = 0;
    entry_bursts = 0;
    entries_taken = 0;
    entries_consumed = 0;
    tap_commits = 0;
    tap_discards = 0;
    tap_dones = 0;
    entry_waits = 0;
    record_waits = 0;
    consume_pct = 5;
    cycle = 0;
    halt = 1'b0;
    cfg = '0;
    out_epoch = '0;
    man_wr = '0;
    man_idx = '0;
    man_epoch = '0;
    ent_valid = 1'b0;
    ent_stream = '0;
    ent_data = '0;
    mcons_wr = '0;
    mcons_idx = '0;
    mcons_epoch = '0;
    frame_done = '0;
    frame_done_tag = '0;
    next_id = 0;
    split_bursts = 0;
    w_beats = 0;
    error_bursts = 0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      err_lo[k] = '1;
      err_hi[k] = '1;
      ref_ring_epoch[k] = 0;
      frame_tag[k] = '0;
      consume_all_req[k] = 0;
      last_due[k] = 0;
      ref_ring_full[k] = 0;
      got_ring_full[k] = 0;
      ring_full_expected[k] = 0;
      ref_places_left[k] = -1;
      hold_until[k] = 0;
      overcommit[k] = 1'b0;
      mbase_cfg[k] = '0;
      msize_cfg[k] = 0;
      entry_on[k] = 1'b0;
      entry_keep_room[k] = 1'b1;
      mconsume_on[k] = 1'b0;
    end
    entry_model_reset();
    repeat (5) @(posedge clk);
    if (awvalid || wvalid || bready) fail("AXI handshake signal high in reset");
    @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "random": test_random();
      "switch": test_switch();
      "ring_epoch": test_ring_epoch();
      "reset":  test_reset();
      "halt":   test_halt();
      "small":  test_small();
      "abort":  test_abort();
      "entry":  test_entry();
      "entry_full": test_entry_full();
      "entry_error": test_entry_error();
      "entry_switch": test_entry_switch();
      "match_halt": test_match_halt();
      default:  fail({"unknown test ", test_name});
    endcase

    wait_idle();
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (ring_content[k].size() != 0) fail($sformatf("stream %0d has unread records", k));
    end
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (match_content[k].size() != 0) fail($sformatf("stream %0d has unread match entries", k));
      if (tap_waiting[k].size() != 0) fail($sformatf("stream %0d has records without a tap end", k));
      if (place_reserved[k] != 0) fail($sformatf("stream %0d has issue pulses without beats", k));
    end
    $display("records %0d, cycles %0d, W beats %0d, split bursts %0d, failed bursts %0d", next_id,
             cycle, w_beats, split_bursts, error_bursts);
    $display("tap commits %0d, discards %0d, frame dones %0d", tap_commits, tap_discards, tap_dones);
    $display("issue pulses %0d, hold spans %0d, cycles a record waited for a pending place %0d",
             issues, room_holds, room_waits);
    if ((room_hold_pm > 0 || test_name == "match_halt") && room_waits == 0) begin
      fail("no record waited for a pending place");
    end
    if (next_entry > 0) begin
      $display("entries %0d, taken %0d, bursts %0d, read back %0d", next_entry, entries_taken,
               entry_bursts, entries_consumed);
      $display("AW queue turns: an entry waited %0d times, a record %0d times", entry_waits,
               record_waits);
      if (test_name == "entry" && (entry_waits == 0 || record_waits == 0)) begin
        fail("records and entries never met at the AW queue");
      end
      if (entry_bursts == 0 || entries_consumed == 0) fail("no entry was written and read back");
    end
    if (abort_pct > 0) begin
      $display("aborts %0d, %0d on a last beat, %0d slots refilled at once, releases %0d", aborts,
               aborts_on_last_beat, refills_same_slot, releases);
      if (releases != next_id - aborts) begin
        fail($sformatf("%0d releases for %0d records", releases, next_id - aborts));
      end
      if (aborts_on_last_beat == 0 || refills_same_slot == 0) fail("no abort met a last beat");
    end
    if (test_name == "random" && (split_bursts == 0 || error_bursts == 0)) begin
      fail("no 4 KB split or no failed burst was produced");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
