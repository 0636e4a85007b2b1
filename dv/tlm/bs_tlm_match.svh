// Previous-frame matcher model, one object per stream

  // Match settings of one epoch, as the bank of the record's epoch holds them
  typedef struct {
    bit enable;
    bit sign;
    int shift;
    int radius;
    int visit_max;
    int ratio;
  } bs_tlm_match_set_t;

  // Expected entry and the walk that produced it
  typedef struct {
    bs_match_entry_t entry;
    int              visits;
    int              walked;
  } bs_tlm_match_out_t;

  typedef enum int {
    MATCH_IGNORED    = 0,
    MATCH_STORED     = 1,
    MATCH_NOT_STORED = 2
  } bs_tlm_match_take_e;

  // Committed record as the matcher sees it. The epoch counts the changes of the stream's
  // output settings without wrapping, so two frames match only under the same settings.
  class bs_tlm_match_rec;
    int ring_idx;
    int frame_num;
    int x;
    int y;
    bit lap;
    shortint desc[DESC_DIM];
    int epoch;
    bs_tlm_match_set_t set;
  endclass

  // Stored keypoint with its int8 components
  class bs_tlm_match_kp;
    int ring_idx;
    int x;
    int y;
    bit lap;
    int desc8[DESC_DIM];
  endclass

  // Keypoints of one bucket, oldest first
  class bs_tlm_match_bucket;
    bs_tlm_match_kp kps[$];
  endclass

  // A frame that holds a region
  class bs_tlm_match_frame;
    longint number;
    int epoch;
    int shift;
    int stored;
    bit cut;
    bs_tlm_match_bucket buckets[longint];
  endclass

  // Query waiting for its previous frame
  class bs_tlm_match_query;
    longint frame;
    bs_tlm_match_rec rec;
    bs_tlm_match_kp kp;
  endclass

  class bs_tlm_match;
    int match_pts;

    // Expected entries in order, the not-stored count since new(), and rule violations
    // of the stimulus
    bs_tlm_match_out_t out[$];
    int not_stored;
    string errors[$];

    // Frames are numbered without wrap from reset on. done_count is the number of frame
    // done events taken, so frame done_count is the oldest frame not yet done.
    protected longint done_count;
    protected int regions_taken;
    protected bs_tlm_match_frame frames[longint];
    protected bs_tlm_match_query queries[$];

    function new(int match_pts = 2560);
      this.match_pts = match_pts;
      not_stored = 0;
      reset();
    endfunction

    // Reset of the unit: every frame, query and expected entry is lost
    function void reset();
      done_count = 0;
      regions_taken = 0;
      frames.delete();
      queries.delete();
      out.delete();
    endfunction

    static function int reduce(int c16);
      int c8 = (c16 + (1 << (MATCH_DESC_SHIFT - 1))) >>> MATCH_DESC_SHIFT;
      if (c8 > 127) return 127;
      if (c8 < -128) return -128;
      return c8;
    endfunction

    static function int distance(bs_tlm_match_kp a, bs_tlm_match_kp b);
      int sum = 0;
      for (int i = 0; i < DESC_DIM; i++) begin
        sum += (a.desc8[i] - b.desc8[i]) * (a.desc8[i] - b.desc8[i]);
      end
      return sum;
    endfunction

    // Frame number of a record, unwrapped against the oldest frame not yet done
    protected function longint unwrap(int frame_num);
      return done_count + longint'((frame_num - int'(done_count % 65536)) & 16'hFFFF);
    endfunction

    protected function longint bucket_key(int bx, int by);
      return (longint'(by) << 32) | longint'(bx);
    endfunction

    // Committed record in ring order. Returns whether the record was stored, not stored
    // (counted) or ignored because its epoch has matching off.
    function bs_tlm_match_take_e commit(bs_tlm_match_rec rec);
      longint n;
      bs_tlm_match_frame f;
      bs_tlm_match_kp kp;
      bs_tlm_match_query q;
      int k;

      if (!rec.set.enable) return MATCH_IGNORED;
      n = unwrap(rec.frame_num);
      if (n > done_count + 8) begin
        errors.push_back($sformatf("record %0d of frame %0d, which is done or far ahead of frame %0d",
                                   rec.ring_idx, rec.frame_num, done_count % 65536));
        return MATCH_IGNORED;
      end

      // Frames n and n + 1 can interleave in the ring, so a frame's first record takes a
      // region even when a record of the next frame came before it
      if (!frames.exists(n)) begin
        f = new();
        f.number = n;
        f.epoch = rec.epoch;
        f.shift = rec.set.shift;
        frames[n] = f;
        regions_taken++;
      end
      f = frames[n];
      if (f.epoch != rec.epoch) begin
        errors.push_back($sformatf("frame %0d has records of epochs %0d and %0d", rec.frame_num,
                                   f.epoch, rec.epoch));
      end

      // MATCH_PTS per frame in ring order
      if (f.stored == match_pts) begin
        f.cut = 1'b1;
        not_stored++;
        return MATCH_NOT_STORED;
      end

      kp = new();
      kp.ring_idx = rec.ring_idx;
      kp.x = rec.x;
      kp.y = rec.y;
      kp.lap = rec.lap;
      for (int i = 0; i < DESC_DIM; i++) kp.desc8[i] = reduce(int'(rec.desc[i]));
      k = rec.set.shift;
      begin
        longint key = bucket_key(rec.x >> (4 + k), rec.y >> (4 + k));
        if (!f.buckets.exists(key)) f.buckets[key] = new();
        f.buckets[key].kps.push_back(kp);
      end
      f.stored++;

      q = new();
      q.frame = n;
      q.rec = rec;
      q.kp = kp;
      queries.push_back(q);
      run();
      return MATCH_STORED;
    endfunction

    // Frame done of the ledger. Frames are done in number order, 0 first after reset.
    function void frame_done(int frame_num);
      if (frame_num != int'(done_count % 65536)) begin
        errors.push_back($sformatf("frame done of frame %0d where frame %0d was due", frame_num,
                                   done_count % 65536));
      end
      done_count++;
      run();

      // Frames before the previous one of every later query
      begin
        longint old[$];
        foreach (frames[n]) if (n < done_count - 1) old.push_back(n);
        foreach (old[i]) frames.delete(old[i]);
      end
    endfunction

    // Queries waiting for their previous frame
    function int waiting();
      return queries.size();
    endfunction

    // Frames that stored a record since reset
    function int region_count();
      return regions_taken;
    endfunction

    // Answer every query whose previous frame is done, in ring order
    protected function void run();
      while (queries.size() > 0 && queries[0].frame <= done_count) begin
        out.push_back(answer(queries.pop_front()));
      end
    endfunction

    protected function bs_tlm_match_out_t answer(bs_tlm_match_query q);
      bs_tlm_match_out_t o;
      bs_tlm_match_frame prev;
      bs_tlm_match_rec rec = q.rec;
      int k = rec.set.shift;
      longint span = longint'(16) << k;
      longint reach = 16 * longint'(rec.set.radius);
      longint bx = rec.x >> (4 + k);
      longint by = rec.y >> (4 + k);
      int candidates = 0;
      bit has_best = 1'b0;
      bit has_second = 1'b0;
      longint best = 0;
      longint second = 0;
      int best_idx = 0;

      o.entry = '0;
      o.entry.ring_idx = RING_IDX_W'(rec.ring_idx);
      o.entry.frame_num = FRAME_NUM_W'(rec.frame_num);
      o.entry.best_dist = '1;
      o.entry.second_dist = '1;
      o.visits = 0;
      o.walked = 0;

      prev = frames.exists(q.frame - 1) ? frames[q.frame-1] : null;
      if (prev == null || prev.epoch != rec.epoch) begin
        o.entry.flags[MFLAG_NO_PREV] = 1'b1;
        return o;
      end
      if (prev.cut) o.entry.flags[MFLAG_PREV_CUT] = 1'b1;

      // Buckets row by row, entries newest first
      for (longint row = by - 1; row <= by + 1; row++) begin
        if (row < 0 || span * row > rec.y + reach || span * (row + 1) <= rec.y - reach) continue;
        for (longint col = bx - 1; col <= bx + 1; col++) begin
          bs_tlm_match_bucket bucket;
          longint key = bucket_key(int'(col), int'(row));
          if (col < 0 || span * col > rec.x + reach || span * (col + 1) <= rec.x - reach) continue;
          if (!prev.buckets.exists(key)) continue;
          bucket = prev.buckets[key];
          o.walked += bucket.kps.size();
          for (int i = bucket.kps.size() - 1; i >= 0; i--) begin
            bs_tlm_match_kp kp = bucket.kps[i];
            longint dx = longint'(rec.x) - kp.x;
            longint dy = longint'(rec.y) - kp.y;
            longint d;
            if (o.visits == rec.set.visit_max) break;
            o.visits++;
            if (dx * dx + dy * dy > reach * reach) continue;
            if (rec.set.sign && kp.lap != rec.lap) continue;

            // Best and second best, ties kept in visit order
            candidates++;
            d = distance(q.kp, kp);
            if (!has_best || d < best) begin
              second = best;
              has_second = has_best;
              best = d;
              best_idx = kp.ring_idx;
              has_best = 1'b1;
            end else if (!has_second || d < second) begin
              second = d;
              has_second = 1'b1;
            end
          end
        end
      end

      o.entry.candidates = (candidates > 255) ? 8'd255 : 8'(candidates);
      o.entry.flags[MFLAG_CAPPED] = o.walked > rec.set.visit_max;
      if (has_best) begin
        o.entry.flags[MFLAG_FOUND] = 1'b1;
        o.entry.best_idx = RING_IDX_W'(best_idx);
        o.entry.best_dist = 32'(best);
        o.entry.flags[MFLAG_RATIO] = !has_second || 256 * best < rec.set.ratio * second;
      end
      if (has_second) o.entry.second_dist = 32'(second);
      return o;
    endfunction
  endclass
