// Scenario and reference of the matcher table testbench.
package tb_match_table_pkg;
  import bs_pkg::*;
  import bs_match_pkg::*;

  typedef struct {
    int stream;
    int epoch;
    int frame;
    int x;
    int y;
    bit sign;
    logic [DESC_DIM-1:0][DESC_OUT_W-1:0] desc;
    bit discard;
    bit dropped;
    int ring_idx;
  } rec_t;

  typedef struct {
    bit is_done;
    int id;
    int frame;
    int delay;
  } item_t;

  class table_model #(
      int NUM_STREAMS = 4,
      int MAX_WIDTH   = 320,
      int MAX_HEIGHT  = 240,
      int MATCH_PTS   = 32
  );
    bs_cfg_t [NUM_STREAMS-1:0][1:0] cfg;
    int end_delay_max;

    function int urand(input int lo, input int hi);
      return lo + int'($urandom % 32'(hi - lo + 1));
    endfunction

    rec_t recs[$];
    int send_order[$];
    item_t items[NUM_STREAMS][$];
    bs_match_entry_t expected[NUM_STREAMS][$];
    int exp_not_stored[NUM_STREAMS];
    // Entries of a stream that must have arrived before a record may be sent, so that the
    // region its frame takes has been released: those of frames two or more before its own
    int need_entries[int];

    // Keypoints of one frame, either fresh or moved copies of the stream's last frame
    rec_t last_frame[NUM_STREAMS][$];

    function void add_frame(input int stream, input int epoch, input int frame, input int count,
                            input int discard_pct, input int cluster);
      rec_t fresh[$];
      for (int i = 0; i < count; i++) begin
        rec_t r;
        r.stream = stream;
        r.epoch  = epoch;
        r.frame  = frame & 16'hFFFF;
        if (last_frame[stream].size() > 0 && urand(0, 3) != 0) begin
          rec_t old;
          old = last_frame[stream][urand(0, last_frame[stream].size()-1)];
          r.x = old.x + urand(-200, 200);
          r.y = old.y + urand(-200, 200);
          r.sign = old.sign;
          for (int j = 0; j < DESC_DIM; j++) begin
            r.desc[j] = DESC_OUT_W'(int'($signed(old.desc[j])) + urand(-600, 600));
          end
        end else begin
          r.x = urand(0, MAX_WIDTH * 16 - 1);
          r.y = urand(0, MAX_HEIGHT * 16 - 1);
          r.sign = 1'(urand(0, 1));
          for (int j = 0; j < DESC_DIM; j++) begin
            r.desc[j] = DESC_OUT_W'(urand(-9000, 9000));
          end
        end
        if (cluster > 0) begin
          r.x = cluster * 16 + urand(0, 160);
          r.y = cluster * 16 + urand(0, 160);
        end
        if (r.x < 0) r.x = 0;
        if (r.y < 0) r.y = 0;
        if (r.x > MAX_WIDTH * 16 - 1) r.x = MAX_WIDTH * 16 - 1;
        if (r.y > MAX_HEIGHT * 16 - 1) r.y = MAX_HEIGHT * 16 - 1;
        r.discard = (urand(0, 99) < discard_pct);
        r.dropped = 1'b0;
        fresh.push_back(r);
      end
      last_frame[stream] = fresh;
      foreach (fresh[i]) begin
        recs.push_back(fresh[i]);
      end
    endfunction

    // Ids of the records of one stream and frame, in the order they were added
    function void frame_ids(input int stream, input int frame, output int ids[$]);
      ids.delete();
      foreach (recs[i]) begin
        if (recs[i].stream == stream && recs[i].frame == (frame & 16'hFFFF)) ids.push_back(i);
      end
    endfunction

    // Ring order: the given records, then the done of their frame
    function void queue_records(input int ids[$]);
      foreach (ids[i]) begin
        item_t it;
        it.is_done = 1'b0;
        it.id = ids[i];
        it.frame = recs[ids[i]].frame;
        it.delay = urand(0, end_delay_max);
        items[recs[ids[i]].stream].push_back(it);
      end
    endfunction

    function void queue_done(input int stream, input int frame, input int delay);
      item_t it;
      it.is_done = 1'b1;
      it.id = -1;
      it.frame = frame & 16'hFFFF;
      it.delay = delay;
      items[stream].push_back(it);
    endfunction

    // Global send order from the per-stream ring orders, streams mixed at random
    function void build_send_order();
      int pos  [NUM_STREAMS];
      int left;
      foreach (pos[k]) pos[k] = 0;
      send_order.delete();
      left = 0;
      for (int k = 0; k < NUM_STREAMS; k++) begin
        foreach (items[k][i]) if (!items[k][i].is_done) left++;
      end
      while (left > 0) begin
        int k;
        k = urand(0, NUM_STREAMS - 1);
        while (pos[k] < items[k].size() && items[k][pos[k]].is_done) pos[k]++;
        if (pos[k] < items[k].size()) begin
          send_order.push_back(items[k][pos[k]].id);
          pos[k]++;
          left--;
        end
      end
    endfunction

    // Reference
    function logic [MATCH_DESC_W-1:0] reduce(input logic [DESC_OUT_W-1:0] c);
      int v;
      v = (int'($signed(c)) + 64) >>> 7;
      if (v > 127) v = 127;
      if (v < -128) v = -128;
      return MATCH_DESC_W'(v);
    endfunction

    function longint distance(input rec_t a, input rec_t b);
      longint sum;
      sum = 0;
      for (int j = 0; j < DESC_DIM; j++) begin
        longint d;
        d = longint'($signed(reduce(a.desc[j]))) - longint'($signed(reduce(b.desc[j])));
        sum += d * d;
      end
      return sum;
    endfunction

    function bs_match_entry_t predict(input rec_t me, input int prev[$], input bit prev_ok,
                                      input bit prev_cut);
      bs_match_entry_t e;
      bs_cfg_t c;
      int k;
      int b16;
      int r16;
      int bx;
      int by;
      int visits;
      bit has_best;
      bit has_second;
      longint best;
      longint second;
      int cand;
      bit capped;
      c = cfg[me.stream][me.epoch%2];
      e = '0;
      e.ring_idx = RING_IDX_W'(me.ring_idx);
      e.frame_num = FRAME_NUM_W'(me.frame);
      e.best_dist = '1;
      e.second_dist = '1;
      if (!prev_ok) begin
        e.flags[MFLAG_NO_PREV] = 1'b1;
        return e;
      end
      e.flags[MFLAG_PREV_CUT] = prev_cut;
      k = int'(c.match_shift);
      b16 = 16 << k;
      r16 = 16 * ((int'(c.match_radius) > (1 << k)) ? (1 << k) : int'(c.match_radius));
      bx = me.x >> (4 + k);
      by = me.y >> (4 + k);
      visits = 0;
      has_best = 0;
      has_second = 0;
      best = 0;
      second = 0;
      cand = 0;
      capped = 0;
      for (int row = by - 1; row <= by + 1 && !capped; row++) begin
        for (int col = bx - 1; col <= bx + 1 && !capped; col++) begin
          if (row < 0 || col < 0) continue;
          if (!(b16 * col <= me.x + r16 && b16 * (col + 1) > me.x - r16)) continue;
          if (!(b16 * row <= me.y + r16 && b16 * (row + 1) > me.y - r16)) continue;
          for (int i = prev.size() - 1; i >= 0 && !capped; i--) begin
            rec_t o;
            o = recs[prev[i]];
            if ((o.x >> (4 + k)) != col || (o.y >> (4 + k)) != row) continue;
            if (visits == int'(c.match_visit_max)) begin
              capped = 1;
              break;
            end
            visits++;
            if ((o.x - me.x) * (o.x - me.x) + (o.y - me.y) * (o.y - me.y) <= r16 * r16
                && (!c.match_sign || o.sign == me.sign)) begin
              longint d;
              d = distance(o, me);
              if (cand < 255) cand++;
              if (!has_best || d < best) begin
                second = best;
                has_second = has_best;
                best = d;
                has_best = 1;
                e.best_idx = RING_IDX_W'(o.ring_idx);
              end else if (!has_second || d < second) begin
                second = d;
                has_second = 1;
              end
            end
          end
        end
      end
      e.flags[MFLAG_CAPPED] = capped;
      e.candidates = 8'(cand);
      if (has_best) e.best_dist = 32'(best);
      if (has_second) e.second_dist = 32'(second);
      e.flags[MFLAG_FOUND] = has_best;
      e.flags[MFLAG_RATIO] = has_best && (!has_second || 256 * best < longint'(c.match_ratio) * second);
      return e;
    endfunction

    // Storage follows the ring order: the first MATCH_PTS committed records of a frame.
    // Records dropped by the writer get no ring index. Epochs count every change of the
    // output settings, so frames of different epochs never match, whatever their 2-bit
    // epochs.
    function void build_expected();
      for (int k = 0; k < NUM_STREAMS; k++) begin
        int stored[int][$];
        int epoch_of[int];
        bit cut[int];
        int order[$];
        int ring_count;
        expected[k].delete();
        exp_not_stored[k] = 0;
        ring_count = 0;
        foreach (items[k][i]) begin
          int id;
          if (items[k][i].is_done) continue;
          id = items[k][i].id;
          if (recs[id].discard || recs[id].dropped) continue;
          recs[id].ring_idx = ring_count & 16'hFFFF;
          ring_count++;
          if (!cfg[k][recs[id].epoch%2].match_enable) continue;
          if (stored[recs[id].frame].size() < MATCH_PTS) begin
            stored[recs[id].frame].push_back(id);
            epoch_of[recs[id].frame] = recs[id].epoch;
            order.push_back(id);
          end else begin
            exp_not_stored[k]++;
            cut[recs[id].frame] = 1;
          end
        end
        foreach (order[i]) begin
          rec_t me;
          int   pf;
          int   prev[$];
          bit   ok;
          me = recs[order[i]];
          pf = (me.frame - 1) & 16'hFFFF;
          ok = stored.exists(pf) && (epoch_of[pf] == me.epoch);
          if (ok) prev = stored[pf];
          expected[k].push_back(predict(me, prev, ok, ok && cut.exists(pf)));
        end
        foreach (items[k][i]) begin
          int id;
          int count;
          if (items[k][i].is_done) continue;
          id = items[k][i].id;
          count = 0;
          foreach (order[j]) begin
            int age;
            age = (recs[id].frame - recs[order[j]].frame) & 16'hFFFF;
            if (age >= 2 && age < 32768) count++;
          end
          need_entries[id] = count;
        end
      end
    endfunction

    // Frames f of every listed stream, with their dones
    function void plain_frames(input int streams, input int frames, input int count_lo,
                               input int count_hi, input int discard_pct);
      for (int f = 0; f < frames; f++) begin
        for (int k = 0; k < streams; k++) begin
          int ids[$];
          add_frame(k, 0, f, urand(count_lo, count_hi), discard_pct, 0);
          frame_ids(k, f, ids);
          queue_records(ids);
          queue_done(k, f, urand(0, 20));
        end
      end
    endfunction
  endclass

endpackage
