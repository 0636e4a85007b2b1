// Matcher model against entries worked out by hand from the matching rules
module tb_match_model
  import bs_pkg::*;
  import bs_tlm_match_pkg::*;
;
  bs_tlm_match m;
  bs_tlm_match_set_t set;
  int epoch;
  int checks;

  task automatic fail(input string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1);
  endtask

  function automatic bs_tlm_match_set_t settings(input bit sign, input int shift, input int radius,
                                                 input int visit_max, input int ratio);
    bs_tlm_match_set_t s;
    s.enable = 1'b1;
    s.sign = sign;
    s.shift = shift;
    s.radius = radius;
    s.visit_max = visit_max;
    s.ratio = ratio;
    return s;
  endfunction

  // Record whose only non-zero component is the first, d0 after reduction
  task automatic commit(input int ring, input int frame, input int x, input int y, input bit lap,
                        input int d0, input bs_tlm_match_take_e want = MATCH_STORED);
    bs_tlm_match_rec r = new();
    bs_tlm_match_take_e got;
    r.ring_idx = ring;
    r.frame_num = frame;
    r.x = x;
    r.y = y;
    r.lap = lap;
    foreach (r.desc[i]) r.desc[i] = 0;
    r.desc[0] = shortint'(128 * d0);
    r.epoch = epoch;
    r.set = set;
    got = m.commit(r);
    if (got != want) fail($sformatf("record %0d taken as %s, expected %s", ring, got.name(), want.name()));
    if (m.errors.size() > 0) fail(m.errors[0]);
  endtask

  task automatic done(input int frame);
    m.frame_done(frame);
    if (m.errors.size() > 0) fail(m.errors[0]);
  endtask

  // Next entry; a distance of -1 stands for none
  task automatic expect_entry(input int ring, input int frame, input int best, input int flags,
                              input int candidates, input longint best_dist,
                              input longint second_dist);
    bs_match_entry_t e;
    bs_match_entry_t got;
    e.ring_idx = RING_IDX_W'(ring);
    e.frame_num = FRAME_NUM_W'(frame);
    e.best_idx = RING_IDX_W'(best);
    e.flags = 8'(flags);
    e.candidates = 8'(candidates);
    e.best_dist = (best_dist < 0) ? '1 : 32'(best_dist);
    e.second_dist = (second_dist < 0) ? '1 : 32'(second_dist);
    if (m.out.size() == 0) fail($sformatf("no entry where record %0d was expected", ring));
    got = m.out.pop_front().entry;
    if (got !== e) begin
      fail($sformatf("record %0d: expected best %0d flags %b cand %0d dist %0d %0d, got %0d %b %0d %0d %0d",
                     ring, best, flags, candidates, best_dist, second_dist, got.best_idx,
                     got.flags, got.candidates, got.best_dist, got.second_dist));
    end
    checks++;
  endtask

  task automatic expect_none();
    if (m.out.size() != 0) fail($sformatf("entry of record %0d not expected", m.out[0].entry.ring_idx));
  endtask

  task automatic fresh(input int match_pts = 2560);
    m = new(match_pts);
    epoch = 0;
  endtask

  initial begin
    int reduce_in[12] = '{-64, -65, 63, 64, 191, 192, 16320, 16352, 32767, -16448, -16449, -32768};
    int reduce_out[12] = '{0, -1, 0, 1, 1, 2, 127, 127, 127, -128, -128, -128};

    // int8 reduction
    foreach (reduce_in[i]) begin
      if (bs_tlm_match::reduce(reduce_in[i]) != reduce_out[i]) begin
        fail($sformatf("reduce(%0d) = %0d, expected %0d", reduce_in[i],
                       bs_tlm_match::reduce(reduce_in[i]), reduce_out[i]));
      end
    end

    // Radius, sign, best and second. Frame 0 has no previous frame. Every keypoint lies in
    // bucket (3, 1), and the query's square (8 pixels) reaches only that bucket.
    fresh();
    set = settings(1'b1, 5, 8, 4, 164);
    commit(10, 0, 1600, 800, 1'b0, 10);
    commit(11, 0, 1660, 820, 1'b0, 13);
    commit(12, 0, 1700, 800, 1'b1, 10);
    commit(13, 0, 1800, 800, 1'b0, 10);
    for (int i = 10; i < 14; i++) expect_entry(i, 0, 0, 4, 0, -1, -1);
    done(0);
    commit(14, 1, 1610, 805, 1'b0, 11);
    expect_entry(14, 1, 10, 3, 2, 1, 4);
    commit(15, 1, 1610, 805, 1'b1, 10);
    expect_entry(15, 1, 12, 3, 1, 0, -1);

    // Capped walk: two of four visited, no sign rule
    fresh();
    set = settings(1'b0, 5, 8, 2, 128);
    commit(20, 0, 1600, 800, 1'b0, 10);
    commit(21, 0, 1660, 820, 1'b0, 13);
    commit(22, 0, 1700, 800, 1'b1, 10);
    commit(23, 0, 1800, 800, 1'b0, 10);
    for (int i = 20; i < 24; i++) expect_entry(i, 0, 0, 4, 0, -1, -1);
    done(0);
    commit(24, 1, 1610, 805, 1'b0, 11);
    expect_entry(24, 1, 22, 19, 1, 1, -1);

    // Equal distances: the earlier candidate in visit order (the newer record) stays best
    fresh();
    set = settings(1'b0, 5, 8, 128, 164);
    commit(0, 0, 1600, 800, 1'b0, 5);
    commit(1, 0, 1600, 800, 1'b0, 5);
    expect_entry(0, 0, 0, 4, 0, -1, -1);
    expect_entry(1, 0, 0, 4, 0, -1, -1);
    done(0);
    commit(2, 1, 1600, 800, 1'b0, 7);
    expect_entry(2, 1, 1, 1, 2, 4, 4);
    commit(3, 1, 1600, 800, 1'b0, 5);
    expect_entry(3, 1, 1, 1, 2, 0, 0);

    // Walk order over two buckets at the frame corner, radius 32 = B
    fresh();
    set = settings(1'b0, 5, 32, 128, 164);
    commit(100, 0, 520, 0, 1'b0, 3);
    commit(101, 0, 0, 300, 1'b0, 3);
    commit(102, 0, 300, 300, 1'b0, 2);
    commit(103, 0, 511, 511, 1'b0, 0);
    for (int i = 100; i < 104; i++) expect_entry(i, 0, 0, 4, 0, -1, -1);
    done(0);
    commit(104, 1, 0, 0, 1'b0, 0);
    expect_entry(104, 1, 102, 3, 2, 4, 9);
    commit(105, 1, 20479, 12799, 1'b0, 0);
    expect_entry(105, 1, 0, 0, 0, -1, -1);

    // Radius and bucket edges: a distance of exactly 16 R is in, one more is out, and a
    // square that ends on a bucket's first column walks that bucket
    fresh();
    set = settings(1'b0, 5, 8, 128, 164);
    commit(0, 0, 1728, 800, 1'b0, 3);
    commit(1, 0, 1729, 800, 1'b0, 1);
    commit(2, 0, 1536, 1000, 1'b0, 2);
    for (int i = 0; i < 3; i++) expect_entry(i, 0, 0, 4, 0, -1, -1);
    done(0);
    commit(3, 1, 1600, 800, 1'b0, 0);
    expect_entry(3, 1, 0, 3, 1, 9, -1);
    commit(4, 1, 1408, 1000, 1'b0, 0);
    expect_entry(4, 1, 2, 3, 1, 4, -1);

    // MATCH_PTS of 2: the third record of frame 0 is not stored and frame 1 has PREV_CUT
    fresh(2);
    set = settings(1'b0, 5, 8, 128, 164);
    commit(0, 0, 1600, 800, 1'b0, 5);
    commit(1, 0, 1600, 800, 1'b0, 6);
    commit(2, 0, 1600, 800, 1'b0, 7, MATCH_NOT_STORED);
    if (m.not_stored != 1) fail("not-stored count");
    expect_entry(0, 0, 0, 4, 0, -1, -1);
    expect_entry(1, 0, 0, 4, 0, -1, -1);
    expect_none();
    done(0);
    commit(3, 1, 1600, 800, 1'b0, 7);
    expect_entry(3, 1, 1, 11, 2, 1, 4);
    commit(4, 1, 1600, 800, 1'b0, 9);
    expect_entry(4, 1, 1, 11, 2, 9, 16);
    done(1);
    commit(5, 2, 1600, 800, 1'b0, 7);
    expect_entry(5, 2, 3, 3, 2, 0, 4);

    // New epoch and an empty frame give NO_PREV, also after four epochs
    fresh();
    set = settings(1'b0, 5, 8, 128, 164);
    commit(0, 0, 1600, 800, 1'b0, 5);
    expect_entry(0, 0, 0, 4, 0, -1, -1);
    done(0);
    epoch = 1;
    commit(1, 1, 1600, 800, 1'b0, 5);
    expect_entry(1, 1, 0, 4, 0, -1, -1);
    done(1);
    commit(2, 2, 1600, 800, 1'b0, 5);
    expect_entry(2, 2, 1, 3, 1, 0, -1);
    done(2);
    epoch = 5;
    commit(3, 3, 1600, 800, 1'b0, 4);
    expect_entry(3, 3, 0, 4, 0, -1, -1);
    done(3);
    done(4);
    commit(4, 5, 1600, 800, 1'b0, 4);
    expect_entry(4, 5, 0, 4, 0, -1, -1);

    // Matching off: no entry, no count, and the next epoch has no previous frame
    fresh();
    set = settings(1'b0, 5, 8, 128, 164);
    set.enable = 1'b0;
    commit(0, 0, 1600, 800, 1'b0, 5, MATCH_IGNORED);
    expect_none();
    done(0);
    epoch = 1;
    set.enable = 1'b1;
    commit(1, 1, 1600, 800, 1'b0, 5);
    expect_entry(1, 1, 0, 4, 0, -1, -1);
    if (m.not_stored != 0) fail("not-stored count with matching off");

    // The first record of frame 0 commits after a record of frame 1 and is still stored.
    // Frame 1 waits for the done of frame 0 and is matched against it, and frame 2 finds
    // both records of frame 1.
    fresh();
    set = settings(1'b0, 5, 8, 128, 164);
    commit(0, 1, 1600, 800, 1'b0, 5);
    commit(1, 0, 1600, 800, 1'b0, 5);
    commit(2, 1, 1600, 800, 1'b0, 7);
    expect_none();
    done(0);
    expect_entry(0, 1, 1, 3, 1, 0, -1);
    expect_entry(1, 0, 0, 4, 0, -1, -1);
    expect_entry(2, 1, 1, 3, 1, 4, -1);
    done(1);
    commit(3, 2, 1600, 800, 1'b0, 7);
    expect_entry(3, 2, 2, 3, 2, 0, 4);
    if (m.not_stored != 0) fail("not-stored count with frames out of commit order");

    // Frame number wrap: frame 0 after frame 65535 is matched against it
    fresh();
    set = settings(1'b0, 5, 8, 128, 164);
    for (int f = 0; f < 65535; f++) done(f);
    commit(0, 65535, 1600, 800, 1'b0, 5);
    expect_entry(0, 65535, 0, 4, 0, -1, -1);
    done(65535);
    commit(1, 0, 1600, 800, 1'b0, 5);
    expect_entry(1, 0, 0, 3, 1, 0, -1);

    // Candidates saturate at 255 (a visit limit above the register's range)
    fresh();
    set = settings(1'b0, 5, 32, 300, 164);
    for (int i = 0; i < 300; i++) commit(i, 0, 1600, 800, 1'b0, 5);
    repeat (300) void'(m.out.pop_front());
    done(0);
    commit(300, 1, 1600, 800, 1'b0, 5);
    expect_entry(300, 1, 299, 1, 255, 0, 0);

    $display("%0d entries as worked out", checks);
    $display("TEST PASSED");
    $finish;
  end
endmodule
