// Directed testbench of the matcher's compare engine. The testbench fills behavioural table
// RAMs with the insert rule, and a reference walk written from the matching rules gives
// every entry, the heads each query must read and the entries it must visit, in order.
module tb_match_engine_directed
  import bs_pkg::*;
  import bs_match_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int MAX_WIDTH   = 1280,
    parameter int MAX_HEIGHT  = 800,
    parameter int MATCH_PTS   = 2560
);
  localparam int ER_ADDR_W = $clog2(MATCH_REGIONS * MATCH_PTS);
  localparam int BX_W = bucket_x_w(MAX_WIDTH);
  localparam int BY_W = bucket_y_w(MAX_HEIGHT);
  localparam int HR_ADDR_W = MREGION_W + BY_W + BX_W;
  localparam int ER_DEPTH = MATCH_REGIONS * MATCH_PTS;
  localparam int HR_DEPTH = MATCH_REGIONS << (BX_W + BY_W);
  localparam int ENTRY_ROW_W = $bits(entry_row_t);
  localparam int HEAD_ROW_W = $bits(head_row_t);
  localparam int WATCHDOG = 4_000_000;
  localparam int OCCUPANCY_SLACK = 16;
  localparam int LATENCY_SLACK = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT connections
  bs_cfg_t    [NUM_STREAMS-1:0][1:0] cfg;
  logic                              q_valid;
  logic                              q_ready;
  query_t                            q;
  logic                              er_en;
  logic       [   STREAM_W-1:0]      er_stream;
  logic       [  ER_ADDR_W-1:0]      er_addr;
  entry_row_t                        er_data;
  logic                              hr_en;
  logic       [   STREAM_W-1:0]      hr_stream;
  logic       [  HR_ADDR_W-1:0]      hr_addr;
  head_row_t                         hr_data;
  logic                              walking;
  logic                              idle;

  bs_mentry_if mentry ();

  bs_match_engine #(
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_WIDTH  (MAX_WIDTH),
      .MAX_HEIGHT (MAX_HEIGHT),
      .MATCH_PTS  (MATCH_PTS)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .q_valid  (q_valid),
      .q_ready  (q_ready),
      .q        (q),
      .er_en    (er_en),
      .er_stream(er_stream),
      .er_addr  (er_addr),
      .er_data  (er_data),
      .hr_en    (hr_en),
      .hr_stream(hr_stream),
      .hr_addr  (hr_addr),
      .hr_data  (hr_data),
      .entry    (mentry),
      .walking  (walking),
      .idle     (idle)
  );

  tb_match_engine_ram #(
      .NUM_STREAMS(NUM_STREAMS),
      .DEPTH      (ER_DEPTH),
      .WIDTH      (ENTRY_ROW_W),
      .ADDR_W     (ER_ADDR_W)
  ) u_entry_ram (
      .clk      (clk),
      .rd_en    (er_en),
      .rd_stream(er_stream),
      .rd_addr  (er_addr),
      .rd_data  (er_data)
  );

  tb_match_engine_ram #(
      .NUM_STREAMS(NUM_STREAMS),
      .DEPTH      (HR_DEPTH),
      .WIDTH      (HEAD_ROW_W),
      .ADDR_W     (HR_ADDR_W)
  ) u_head_ram (
      .clk      (clk),
      .rd_en    (hr_en),
      .rd_stream(hr_stream),
      .rd_addr  (hr_addr),
      .rd_data  (hr_data)
  );

  assign mentry.ended = '0;

  // What the reference expects of one query
  typedef struct {
    query_t          query;
    bs_match_entry_t entry;
    int              own_addr;
    int              heads[$];
    int              visits[$];
    longint          start;
  } expect_t;

  // Test knobs and state
  string                        test_name;
  int unsigned                  seed;
  int                           ready_pct;
  int                           max_pts;
  int                           held_off;
  int                           gap_pct;
  longint                       cycle;
  entry_row_t                   stored              [NUM_STREAMS] [MATCH_REGIONS][$];
  logic        [RING_IDX_W-1:0] ring_next           [NUM_STREAMS];
  query_t                       pending             [          $];
  expect_t                      walk_now            [          $];
  expect_t                      out_expect          [          $];
  int                           heads_seen          [          $];
  int                           visits_seen         [          $];
  int                           own_seen;
  logic                         first_er;
  longint                       offered_since;
  longint                       last_start;
  int                           last_visits;
  logic                         last_prev_valid;
  int                           no_prev_gap_max;
  int                           no_prev_latency_max;
  logic                         last_valid;
  logic                         head_was_valid;
  logic                         head_popped;
  int                           checked;
  int                           gap_pairs;
  int                           gap_excess_max;
  longint                       gap_sum;
  int                           gap_max;
  int                           latency_excess_max;
  int                           found_count;
  int                           ratio_count;
  int                           capped_count;
  int                           no_prev_count;
  int                           tie_count;
  int                           visit_total;
  logic                         rst_q;

  function automatic void fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1);
  endfunction

  function automatic int urand(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // Table building with the insert rule
  function automatic int head_addr(input int region, input int row, input int col);
    return (region << (BX_W + BY_W)) | (row << BX_W) | col;
  endfunction

  function automatic void clear_region(input int stream, input int region);
    for (int b = 0; b < (1 << (BX_W + BY_W)); b++) begin
      head_row_t head;
      head = u_head_ram.peek(stream, (region << (BX_W + BY_W)) + b);
      head.count = '0;
      u_head_ram.write(stream, (region << (BX_W + BY_W)) + b, head);
    end
    stored[stream][region].delete();
  endfunction

  function automatic void insert(input int stream, input int region, input int shift,
                                 input entry_row_t kp);
    int slot;
    int addr;
    head_row_t head;
    entry_row_t row;
    slot = stored[stream][region].size();
    if (slot >= MATCH_PTS) fail("scene stores more than MATCH_PTS keypoints");
    kp.ring_idx = ring_next[stream];
    ring_next[stream] = ring_next[stream] + 1'b1;
    addr = head_addr(region, int'(kp.y) >> (4 + shift), int'(kp.x) >> (4 + shift));
    head = u_head_ram.peek(stream, addr);
    row = kp;
    row.link = head.h1;
    u_entry_ram.write(stream, region * MATCH_PTS + slot, row);
    head.h1 = head.h0;
    head.h0 = MSLOT_W'(slot);
    head.count = head.count + 1'b1;
    u_head_ram.write(stream, addr, head);
    stored[stream][region].push_back(row);
  endfunction

  // Keypoints. Descriptor modes: 0 full range, 1 three values (many equal distances),
  // 2 a copy of the parent with small noise
  function automatic entry_row_t make_kp(input int x, input int y, input bit sign, input int mode,
                                         input entry_row_t parent);
    entry_row_t kp;
    kp = '0;
    kp.x = COORD_W'(x);
    kp.y = COORD_W'(y);
    kp.sign = sign;
    for (int i = 0; i < DESC_DIM; i++) begin
      int value;
      case (mode)
        0: value = urand(-128, 127);
        1: value = urand(-1, 1);
        default: begin
          value = int'($signed(parent.desc[8*i+:8])) + urand(-3, 3);
          if (value > 127) value = 127;
          if (value < -128) value = -128;
        end
      endcase
      kp.desc[8*i+:8] = 8'(value);
    end
    return kp;
  endfunction

  function automatic entry_row_t same_desc(input int x, input int y, input bit sign,
                                           input entry_row_t parent);
    entry_row_t kp;
    kp = parent;
    kp.x = COORD_W'(x);
    kp.y = COORD_W'(y);
    kp.sign = sign;
    return kp;
  endfunction

  function automatic void set_bank(input int stream, input int bank, input bit sign,
                                   input int shift, input int radius, input int visit_max,
                                   input int ratio);
    cfg[stream][bank] = '0;
    cfg[stream][bank].match_enable = 1'b1;
    cfg[stream][bank].match_sign = sign;
    cfg[stream][bank].match_shift = MATCH_SHIFT_W'(shift);
    cfg[stream][bank].match_radius = MATCH_RADIUS_W'(radius);
    cfg[stream][bank].match_visit_max = MATCH_VISIT_W'(visit_max);
    cfg[stream][bank].match_ratio = MATCH_RATIO_W'(ratio);
  endfunction

  function automatic query_t make_query(input int stream, input int epoch, input int frame_num,
                                        input int q_region, input int q_slot, input bit prev_valid,
                                        input int p_region, input bit prev_cut);
    query_t query;
    query = '0;
    query.stream = STREAM_W'(stream);
    query.epoch = EPOCH_W'(epoch);
    query.frame_num = FRAME_NUM_W'(frame_num);
    query.q_region = MREGION_W'(q_region);
    query.q_slot = MSLOT_W'(q_slot);
    query.prev_valid = prev_valid;
    query.p_region = MREGION_W'(p_region);
    query.prev_cut = prev_cut;
    return query;
  endfunction

  // Reference walk from the matching rules
  function automatic int distance(input entry_row_t a, input entry_row_t b);
    int sum;
    sum = 0;
    for (int i = 0; i < DESC_DIM; i++) begin
      int d;
      d = int'($signed(a.desc[8*i+:8])) - int'($signed(b.desc[8*i+:8]));
      sum += d * d;
    end
    return sum;
  endfunction

  function automatic expect_t reference(input query_t query);
    expect_t    result;
    bs_cfg_t    set;
    entry_row_t own;
    int shift, bucket, radius, visit_max, bx, by, total, count;
    bit has_best, has_second;
    int best, second, best_idx;
    set = cfg[query.stream][query.epoch[0]];
    own = stored[query.stream][query.q_region][query.q_slot];
    result.query = query;
    result.own_addr = query.q_region * MATCH_PTS + query.q_slot;
    result.entry = '0;
    result.entry.ring_idx = own.ring_idx;
    result.entry.frame_num = query.frame_num;
    result.entry.flags[MFLAG_PREV_CUT] = query.prev_cut;
    result.entry.best_dist = '1;
    result.entry.second_dist = '1;
    if (!query.prev_valid) begin
      result.entry.flags[MFLAG_NO_PREV] = 1'b1;
      return result;
    end
    shift = set.match_shift;
    bucket = 1 << shift;
    radius = (set.match_radius > bucket) ? bucket : set.match_radius;
    visit_max = set.match_visit_max;
    bx = int'(own.x) >> (4 + shift);
    by = int'(own.y) >> (4 + shift);
    total = 0;
    count = 0;
    has_best = 0;
    has_second = 0;
    best = 0;
    second = 0;
    best_idx = 0;
    for (int row = by - 1; row <= by + 1; row++) begin
      if (row < 0) continue;
      if (!(16 * bucket * row <= int'(own.y) + 16 * radius &&
            16 * bucket * (row + 1) > int'(own.y) - 16 * radius))
        continue;
      for (int col = bx - 1; col <= bx + 1; col++) begin
        if (col < 0) continue;
        if (!(16 * bucket * col <= int'(own.x) + 16 * radius &&
              16 * bucket * (col + 1) > int'(own.x) - 16 * radius))
          continue;
        result.heads.push_back(head_addr(query.p_region, row, col));
        for (int slot = stored[query.stream][query.p_region].size() - 1; slot >= 0; slot--) begin
          entry_row_t kp;
          int dx, dy, d;
          kp = stored[query.stream][query.p_region][slot];
          if ((int'(kp.x) >> (4 + shift)) != col || (int'(kp.y) >> (4 + shift)) != row) continue;
          total++;
          if (result.visits.size() == visit_max) continue;
          result.visits.push_back(query.p_region * MATCH_PTS + slot);
          dx = int'(own.x) - int'(kp.x);
          dy = int'(own.y) - int'(kp.y);
          if (dx * dx + dy * dy > 256 * radius * radius) continue;
          if (set.match_sign && kp.sign != own.sign) continue;
          if (count < 255) count++;
          d = distance(own, kp);
          if (!has_best || d < best) begin
            has_second = has_best;
            second = best;
            has_best = 1;
            best = d;
            best_idx = kp.ring_idx;
          end else if (!has_second || d < second) begin
            has_second = 1;
            second = d;
          end
        end
      end
    end
    result.entry.candidates = 8'(count);
    result.entry.flags[MFLAG_CAPPED] = (total > visit_max);
    if (has_best) begin
      result.entry.flags[MFLAG_FOUND] = 1'b1;
      result.entry.best_idx = RING_IDX_W'(best_idx);
      result.entry.best_dist = 32'(best);
      result.entry.flags[MFLAG_RATIO] =
          !has_second || (longint'(256) * best < longint'(set.match_ratio) * second);
    end
    if (has_second) result.entry.second_dist = 32'(second);
    return result;
  endfunction

  // Reads of the query that walked last, against its reference
  function automatic void check_walk();
    expect_t want;
    if (walk_now.size() == 0) return;
    want = walk_now.pop_front();
    if (own_seen != want.own_addr) begin
      fail($sformatf("own entry read at %0d, expected %0d", own_seen, want.own_addr));
    end
    if (heads_seen != want.heads) begin
      fail($sformatf(
           "query of stream %0d slot %0d read heads %p, expected %p",
           want.query.stream,
           want.query.q_slot,
           heads_seen,
           want.heads
           ));
    end
    if (visits_seen != want.visits) begin
      fail($sformatf(
           "query of stream %0d slot %0d visited %0d entries %p, expected %0d %p",
           want.query.stream,
           want.query.q_slot,
           visits_seen.size(),
           visits_seen,
           want.visits.size(),
           want.visits
           ));
    end
    heads_seen.delete();
    visits_seen.delete();
  endfunction

  function automatic void compare_entry(input expect_t want, input logic [STREAM_W-1:0] stream,
                                        input bs_match_entry_t got);
    if (stream != want.query.stream || got != want.entry) begin
      fail($sformatf(
           {
             "entry of stream %0d ring index %0d: got stream %0d idx %0d frame %0d ",
             "best %0d flags %b cand %0d dist %0d/%0d, expected idx %0d frame %0d ",
             "best %0d flags %b cand %0d dist %0d/%0d"
           },
           want.query.stream,
           want.entry.ring_idx,
           stream,
           got.ring_idx,
           got.frame_num,
           got.best_idx,
           got.flags[4:0],
           got.candidates,
           got.best_dist,
           got.second_dist,
           want.entry.ring_idx,
           want.entry.frame_num,
           want.entry.best_idx,
           want.entry.flags[4:0],
           want.entry.candidates,
           want.entry.best_dist,
           want.entry.second_dist
           ));
    end
    checked++;
    if (want.entry.flags[MFLAG_FOUND]) found_count++;
    if (want.entry.flags[MFLAG_RATIO]) ratio_count++;
    if (want.entry.flags[MFLAG_CAPPED]) capped_count++;
    if (want.entry.flags[MFLAG_NO_PREV]) no_prev_count++;
    if (want.entry.flags[MFLAG_FOUND] && want.entry.best_dist == want.entry.second_dist) begin
      tie_count++;
    end
  endfunction

  // Query driver, read monitor, entry sink and cycle figures
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog");

    if (rst_n && !rst_q && test_name == "reset" && cycle > 10 && !(q_valid && q_ready)) begin
      fail("query not taken in the first cycle after reset");
    end
    rst_q <= rst_n;
    // Entries are checked from the second cycle of reset, because the reset is synchronous
    // and an entry offered before it is still shown in its first cycle
    if (!rst_n) begin
      if (q_ready) fail("q_ready high in reset");
      if (!rst_q && cycle > 2 && mentry.valid) fail("entry valid in reset");
    end

    // A query that waits only for a place in the entry FIFO
    if (rst_n && q_valid && !q_ready && !walking) held_off++;

    // Reads
    if (rst_n && er_en) begin
      if (first_er) own_seen = int'(er_addr);
      else visits_seen.push_back(int'(er_addr));
      first_er = 1'b0;
    end
    if (rst_n && hr_en) heads_seen.push_back(int'(hr_addr));

    // Entries
    if (rst_n && mentry.valid) begin
      if (!head_was_valid || head_popped) begin
        int excess;
        if (out_expect.size() == 0) fail("entry without a query");
        excess = int'(cycle - out_expect[0].start) - out_expect[0].visits.size();
        if (excess > latency_excess_max) latency_excess_max = excess;
        if (!out_expect[0].query.prev_valid && excess > no_prev_latency_max) begin
          no_prev_latency_max = excess;
        end
        if (ready_pct == 100 && excess > LATENCY_SLACK) begin
          fail($sformatf(
               "entry %0d cycles after its start with %0d visits",
               excess + out_expect[0].visits.size(),
               out_expect[0].visits.size()
               ));
        end
      end
      if (mentry.ready) begin
        compare_entry(out_expect.pop_front(), mentry.stream, mentry.entry);
      end
    end
    head_was_valid <= rst_n && mentry.valid;
    head_popped <= mentry.valid && mentry.ready;
    mentry.ready <= (urand(0, 99) < ready_pct);

    // Query start
    if (rst_n && q_valid && q_ready) begin
      expect_t want;
      check_walk();
      want = reference(q);
      want.start = cycle;
      walk_now.push_back(want);
      out_expect.push_back(want);
      first_er = 1'b1;
      visit_total += want.visits.size();
      if (last_valid && offered_since <= last_start + 1) begin
        int gap;
        gap = int'(cycle - last_start);
        gap_pairs++;
        gap_sum += gap;
        if (gap > gap_max) gap_max = gap;
        if (gap - last_visits > gap_excess_max) gap_excess_max = gap - last_visits;
        if (!last_prev_valid && gap > no_prev_gap_max) no_prev_gap_max = gap;
        if (ready_pct == 100 && gap > last_visits + OCCUPANCY_SLACK) begin
          fail($sformatf("next query %0d cycles after a query of %0d visits", gap, last_visits));
        end
      end
      last_valid = 1'b1;
      last_start = cycle;
      last_visits = want.visits.size();
      last_prev_valid = q.prev_valid;
      void'(pending.pop_front());
    end

    if (pending.size() != 0 && (q_valid && !(q_ready && rst_n) || urand(0, 99) >= gap_pct)) begin
      if (!q_valid || (q_ready && rst_n)) offered_since = cycle + 1;
      q_valid <= 1'b1;
      q <= pending[0];
    end else begin
      q_valid <= 1'b0;
      q <= 'x;
    end
  end

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      if (pending.size() == 0 && !q_valid && idle && out_expect.size() == 0) quiet++;
      else quiet = 0;
    end
    check_walk();
  endtask

  // Scenes
  // Stream 0: 200 keypoints of the previous frame in one bucket at k = 6. Half of the
  // queries sit in that bucket, half one bucket up and left, so the full bucket is the last
  // of nine walked and the walk reads every head before its visits start.
  task automatic scene_one_bucket();
    entry_row_t none;
    none = '0;
    set_bank(0, 0, 0, 6, 64, 128, 164);
    clear_region(0, 0);
    clear_region(0, 1);
    for (int i = 0; i < 200; i++) begin
      insert(0, 0, 6, make_kp(
             urand(256 * 16, 320 * 16 - 1), urand(256 * 16, 320 * 16 - 1), urand(0, 1), 0, none));
    end
    for (int i = 0; i < 16; i++) begin
      int base;
      base = (i < 8) ? 256 : 192;
      insert(0, 1, 6, make_kp(
             urand(
                 base * 16, (base + 64) * 16 - 1
             ),
             urand(
                 base * 16, (base + 64) * 16 - 1
             ),
             urand(
                 0, 1
             ),
             0,
             none
             ));
    end
    for (int i = 0; i < 16; i++) pending.push_back(make_query(0, 0, 7, 1, i, 1, 0, 0));
  endtask

  // Walked buckets without entries, and a previous frame without keypoints
  task automatic scene_empty();
    entry_row_t none;
    none = '0;
    set_bank(1, 1, 0, 5, 20, 64, 200);
    clear_region(1, 0);
    clear_region(1, 2);
    for (int i = 0; i < 60; i++) begin
      insert(1, 0, 5, make_kp(urand(700 * 16, 1000 * 16), urand(16, 780 * 16), 0, 0, none));
    end
    for (int i = 0; i < 20; i++) begin
      insert(1, 2, 5, make_kp(urand(0, 600 * 16), urand(0, 799 * 16), 0, 0, none));
    end
    for (int i = 0; i < 20; i++) pending.push_back(make_query(1, 1, 100, 2, i, 1, 0, 1));
    if (NUM_STREAMS > 2) begin
      set_bank(2, 0, 1, 7, 128, 128, 255);
      clear_region(2, 1);
      clear_region(2, 0);
      for (int i = 0; i < 10; i++) begin
        insert(2, 0, 7, make_kp(urand(0, 1279 * 16), urand(0, 799 * 16), 1, 0, none));
      end
      for (int i = 0; i < 10; i++) pending.push_back(make_query(2, 2, 9, 0, i, 1, 1, 0));
    end
  endtask

  // Keypoints and queries against every edge of the largest frame, and queries on the
  // fractions where a neighbouring column or row starts or stops being walked
  task automatic scene_border();
    entry_row_t none;
    int width16, height16;
    int edges[8] = '{159, 160, 351, 352, 0, 511, 158, 353};
    none = '0;
    width16 = MAX_WIDTH * 16;
    height16 = MAX_HEIGHT * 16;
    set_bank(0, 1, 0, 5, 32, 128, 164);
    set_bank(0, 0, 0, 5, 10, 40, 164);
    clear_region(0, 0);
    clear_region(0, 1);
    clear_region(0, 2);
    for (int i = 0; i < 150; i++) begin
      int x, y;
      case (i % 4)
        0: begin
          x = urand(0, 48 * 16);
          y = urand(0, height16 - 1);
        end
        1: begin
          x = urand(width16 - 48 * 16, width16 - 1);
          y = urand(0, height16 - 1);
        end
        2: begin
          x = urand(0, width16 - 1);
          y = urand(0, 48 * 16);
        end
        default: begin
          x = urand(0, width16 - 1);
          y = urand(height16 - 48 * 16, height16 - 1);
        end
      endcase
      insert(0, 0, 5, make_kp(x, y, 0, 1, none));
    end
    // Corners and edges
    insert(0, 1, 5, make_kp(0, 0, 0, 1, none));
    insert(0, 1, 5, make_kp(width16 - 1, height16 - 1, 0, 1, none));
    insert(0, 1, 5, make_kp(0, height16 - 1, 0, 1, none));
    insert(0, 1, 5, make_kp(width16 - 1, 0, 0, 1, none));
    for (int i = 0; i < 12; i++) begin
      case (i % 4)
        0: insert(0, 1, 5, make_kp(urand(0, 40 * 16), urand(0, height16 - 1), 0, 1, none));
        1:
        insert(0, 1, 5, make_kp(
               urand(width16 - 40 * 16, width16 - 1), urand(0, height16 - 1), 0, 1, none));
        2: insert(0, 1, 5, make_kp(urand(0, width16 - 1), urand(0, 40 * 16), 0, 1, none));
        default:
        insert(0, 1, 5, make_kp(
               urand(0, width16 - 1), urand(height16 - 40 * 16, height16 - 1), 0, 1, none));
      endcase
    end
    for (int i = 0; i < 16; i++) pending.push_back(make_query(0, 1, 2, 1, i, 1, 0, 0));

    // Bucket edges at R = 10 px: left neighbour while frac < 160, right one from frac 352
    for (int i = 0; i < 40; i++) begin
      insert(0, 2, 5, make_kp(urand(60 * 16, 260 * 16), urand(60 * 16, 260 * 16), 0, 1, none));
    end
    for (int i = 0; i < 8; i++) begin
      insert(0, 1, 5, make_kp(4 * 512 + edges[i], 4 * 512 + edges[7-i], 0, 1, none));
    end
    for (int i = 16; i < 24; i++) pending.push_back(make_query(0, 2, 3, 1, i, 1, 2, 0));
  endtask

  // Equal distances: every keypoint near the query has its descriptor, so the best is the
  // first visited and the second ties with it, and a query whose candidates tie on the second
  task automatic scene_ties();
    entry_row_t base;
    entry_row_t other;
    entry_row_t none;
    int s;
    none = '0;
    s = NUM_STREAMS - 1;
    base = make_kp(0, 0, 0, 0, none);
    other = make_kp(0, 0, 0, 2, base);
    set_bank(s, 0, 0, 5, 32, 128, 255);
    clear_region(s, 1);
    clear_region(s, 2);
    // Previous frame: bucket (3, 3) and (4, 3), five copies each, and two copies of the
    // other descriptor in (3, 4)
    for (int i = 0; i < 5; i++)
      insert(s, 1, 5, same_desc(3 * 512 + 400 + i, 3 * 512 + 300, 0, base));
    for (int i = 0; i < 5; i++)
      insert(s, 1, 5, same_desc(4 * 512 + 20 + i, 3 * 512 + 300, 0, base));
    for (int i = 0; i < 2; i++)
      insert(s, 1, 5, same_desc(3 * 512 + 450, 4 * 512 + 10 + i, 0, other));
    insert(s, 2, 5, same_desc(3 * 512 + 500, 3 * 512 + 500, 0, base));
    insert(s, 2, 5, same_desc(3 * 512 + 500, 3 * 512 + 500, 0, other));
    insert(s, 2, 5, same_desc(4 * 512 + 2, 4 * 512 + 2, 0, other));
    for (int i = 0; i < 3; i++) pending.push_back(make_query(s, 2, 50, 2, i, 1, 1, 0));
  endtask

  // Sign rule on and off, with the nearest keypoint of the other sign
  task automatic scene_sign();
    entry_row_t base;
    entry_row_t none;
    none = '0;
    base = make_kp(0, 0, 0, 0, none);
    set_bank(0, 0, 1, 6, 40, 128, 164);
    set_bank(0, 1, 0, 6, 40, 128, 164);
    clear_region(0, 0);
    clear_region(0, 1);
    for (int i = 0; i < 30; i++) begin
      insert(0, 0, 6, make_kp(urand(5000, 9000), urand(5000, 9000), i % 2, 2, base));
    end
    insert(0, 0, 6, same_desc(7000, 7000, 1, base));
    insert(0, 1, 6, same_desc(7000, 7010, 0, base));
    insert(0, 1, 6, same_desc(7010, 7000, 1, base));
    for (int i = 0; i < 10; i++) begin
      insert(0, 1, 6, make_kp(urand(5000, 9000), urand(5000, 9000), i % 2, 2, base));
    end
    for (int i = 0; i < 12; i++) pending.push_back(make_query(0, 0, 1, 1, i, 1, 0, 0));
    for (int i = 0; i < 12; i++) pending.push_back(make_query(0, 1, 1, 1, i, 1, 0, 0));
  endtask

  // Candidates exactly on the radius and one step outside it, and a radius above the
  // bucket size that is taken as 2^k
  task automatic scene_radius();
    entry_row_t none;
    int cx, cy;
    int dx[4] = '{512, 513, -512, 0};
    int dy[4] = '{0, 0, 0, 513};
    int offsets[16][2] = '{
        '{80, 0},
        '{81, 0},
        '{-80, 0},
        '{0, -81},
        '{48, 64},
        '{48, 65},
        '{-64, -48},
        '{-65, 48},
        '{56, 56},
        '{57, 57},
        '{0, 80},
        '{0, -80},
        '{-1, 80},
        '{79, 13},
        '{79, 12},
        '{0, 0}
    };
    none = '0;
    cx   = 5 * 512 + 100;
    cy   = 6 * 512 + 300;
    set_bank(1, 0, 0, 5, 5, 128, 164);
    set_bank(1, 1, 0, 5, 200, 128, 164);
    clear_region(1, 0);
    clear_region(1, 1);
    clear_region(1, 2);
    for (int i = 0; i < 16; i++) begin
      insert(1, 0, 5, make_kp(cx + offsets[i][0], cy + offsets[i][1], 0, 0, none));
    end
    insert(1, 1, 5, make_kp(cx, cy, 0, 0, none));
    pending.push_back(make_query(1, 0, 11, 1, 0, 1, 0, 0));
    // Each of these queries has one keypoint near it, 512 away (in) or 513 (out)
    for (int i = 0; i < 4; i++) begin
      insert(1, 2, 5, make_kp(cx + 2048 * i + dx[i], cy + dy[i], 0, 0, none));
      insert(1, 1, 5, make_kp(cx + 2048 * i, cy, 0, 0, none));
      pending.push_back(make_query(1, 1, 12, 1, i + 1, 1, 2, 0));
    end
  endtask

  // Queries without a previous frame between ordinary ones, PREV_CUT either way
  task automatic scene_no_prev();
    entry_row_t none;
    none = '0;
    set_bank(0, 0, 0, 5, 32, 16, 164);
    clear_region(0, 0);
    clear_region(0, 1);
    for (int i = 0; i < 60; i++)
      insert(0, 0, 5, make_kp(urand(0, 4000), urand(0, 4000), 0, 1, none));
    for (int i = 0; i < 30; i++)
      insert(0, 1, 5, make_kp(urand(0, 4000), urand(0, 4000), 0, 1, none));
    for (int i = 0; i < 30; i++) begin
      pending.push_back(make_query(0, 0, 3, 1, i, i % 3 != 0, 0, i % 2 == 0));
    end
  endtask

  // Random scenes on every stream: three frames each, the second and third moved copies of
  // the one before with noisy descriptors, settings drawn per bank
  task automatic scene_random(input int max_pts);
    int epoch_of[NUM_STREAMS][3];
    query_t per_stream[NUM_STREAMS][$];
    int left;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int b = 0; b < 2; b++) begin
        int shift;
        shift = urand(5, 7);
        set_bank(s, b, urand(0, 1), shift, (urand(0, 4) == 0) ? urand(1, 255) : urand(1, 1 << shift
                 ), (urand(0, 2) == 0) ? urand(1, 16) : urand(1, 128), urand(0, 255));
      end
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      int e;
      e = urand(0, 3);
      epoch_of[s][0] = e;
      epoch_of[s][1] = e;
      epoch_of[s][2] = (urand(0, 3) == 0) ? (e + 1) % 4 : e;
      for (int f = 0; f < 3; f++) begin
        int count, shift, width16, height16, mode;
        shift = cfg[s][epoch_of[s][f]%2].match_shift;
        width16 = urand(64, MAX_WIDTH) * 16;
        height16 = urand(48, MAX_HEIGHT) * 16;
        clear_region(s, f);
        count = urand(0, max_pts);
        mode  = urand(0, 1);
        for (int i = 0; i < count; i++) begin
          entry_row_t kp;
          if (f > 0 && stored[s][f-1].size() > 0 && urand(0, 3) != 0) begin
            entry_row_t parent;
            int x, y;
            parent = stored[s][f-1][urand(0, stored[s][f-1].size()-1)];
            x = int'(parent.x) + urand(-300, 300);
            y = int'(parent.y) + urand(-300, 300);
            x = (x < 0) ? 0 : (x >= MAX_WIDTH * 16) ? MAX_WIDTH * 16 - 1 : x;
            y = (y < 0) ? 0 : (y >= MAX_HEIGHT * 16) ? MAX_HEIGHT * 16 - 1 : y;
            kp = make_kp(x, y, (urand(0, 4) == 0) ? !parent.sign : parent.sign, 2, parent);
          end else begin
            int cx, cy;
            // Clusters make full buckets
            cx = urand(0, width16 - 1);
            cy = urand(0, height16 - 1);
            if (urand(0, 1) == 0) begin
              cx = (cx / 1024) * 1024 + urand(0, 1023) % 512;
              cy = (cy / 1024) * 1024 + urand(0, 1023) % 512;
              cx = (cx >= MAX_WIDTH * 16) ? MAX_WIDTH * 16 - 1 : cx;
              cy = (cy >= MAX_HEIGHT * 16) ? MAX_HEIGHT * 16 - 1 : cy;
            end
            kp = make_kp(cx, cy, urand(0, 1), mode, kp);
          end
          insert(s, f, shift, kp);
        end
        for (int i = 0; i < count; i++) begin
          per_stream[s].push_back(make_query(
                                  s,
                                  epoch_of[s][f],
                                  40 + f,
                                  f,
                                  i,
                                  f > 0 && epoch_of[s][f] == epoch_of[s][f-1],
                                  f - 1,
                                  urand(
                                      0, 7) == 0
                                  ));
        end
      end
    end
    // Streams interleave, each in its own order
    left = 0;
    for (int s = 0; s < NUM_STREAMS; s++) left += per_stream[s].size();
    while (left > 0) begin
      int s;
      s = urand(0, NUM_STREAMS - 1);
      if (per_stream[s].size() == 0) continue;
      pending.push_back(per_stream[s].pop_front());
      left--;
    end
  endtask

  // Reset in mid-traffic, then a query offered in the first cycle after reset
  task automatic run_reset();
    int stop_at;
    scene_random(60);
    stop_at = urand(200, 2000);
    repeat (stop_at) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    if (walking || idle) fail("engine busy or idle in reset");
    @(negedge clk);
    // Everything in flight is lost; the queries left start over on a new reference
    walk_now.delete();
    out_expect.delete();
    heads_seen.delete();
    visits_seen.delete();
    last_valid = 1'b0;
    if (pending.size() == 0) fail("reset came after the last query");
    first_er = 1'b0;
    rst_n = 1'b1;
    $display("reset at cycle %0d with %0d queries left", stop_at, pending.size());
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("pts=%d", max_pts)) max_pts = 160;
    cycle = 0;
    rst_q = 1'b0;
    cfg = '0;
    q_valid = 1'b0;
    q = '0;
    mentry.ready = 1'b0;
    first_er = 1'b0;
    own_seen = -1;
    last_valid = 1'b0;
    offered_since = 0;
    head_was_valid = 1'b0;
    head_popped = 1'b0;
    checked = 0;
    gap_pairs = 0;
    gap_sum = 0;
    gap_max = 0;
    gap_excess_max = -1000;
    latency_excess_max = -1000;
    no_prev_gap_max = 0;
    held_off = 0;
    no_prev_latency_max = 0;
    found_count = 0;
    ratio_count = 0;
    capped_count = 0;
    no_prev_count = 0;
    tie_count = 0;
    visit_total = 0;
    for (int s = 0; s < NUM_STREAMS; s++) ring_next[s] = RING_IDX_W'(urand(0, 65535));
    u_entry_ram.scramble();
    u_head_ram.scramble();
    repeat (5) @(posedge clk);
    @(negedge clk);

    case (test_name)
      "one_bucket": scene_one_bucket();
      "empty": scene_empty();
      "border": scene_border();
      "ties": scene_ties();
      "sign": scene_sign();
      "radius": scene_radius();
      "no_prev": scene_no_prev();
      "random": scene_random(max_pts);
      "reset": ;
      default: fail({"unknown test ", test_name});
    endcase
    rst_n = 1'b1;
    if (test_name == "reset") run_reset();
    wait_idle();

    $display("queries %0d, cycles %0d, visits %0d", checked, cycle, visit_total);
    $display("found %0d, ratio %0d, capped %0d, no previous %0d, best ties %0d", found_count,
             ratio_count, capped_count, no_prev_count, tie_count);
    if (gap_pairs > 0) begin
      $display("back-to-back starts %0d: mean %0.1f cycles, longest %0d, at most V + %0d",
               gap_pairs, real'(gap_sum) / gap_pairs, gap_max, gap_excess_max);
    end
    $display("start to entry valid: at most V + %0d cycles", latency_excess_max);
    $display("cycles a query waited for a place in the entry FIFO: %0d", held_off);
    if (no_prev_count > 0) begin
      $display("without a previous frame: next start after %0d cycles, entry valid after %0d",
               no_prev_gap_max, no_prev_latency_max);
    end
    case (test_name)
      "one_bucket": if (capped_count != checked) fail("a walk of the full bucket was not capped");
      "empty": if (found_count != 0) fail("a match in empty buckets");
      "ties": if (tie_count == 0) fail("no tie reached the entry");
      "no_prev": if (no_prev_count == 0) fail("no query without a previous frame");
      "sign", "radius": if (found_count == 0) fail("no match");
      "random": if (ready_pct < 50 && held_off == 0) fail("the entry FIFO never held off a query");
      default: ;
    endcase
    $display("TEST PASSED");
    $finish;
  end

endmodule
