// Reference model of the multi-scaled store: frames, grid and Haar values with the
// border rule, row numbering and row lifetimes.
package msr_model_pkg;
  import bs_pkg::*;

  localparam int NUM_RINGS = 2;
  localparam int RING_SII = 0;
  localparam int RING_HAAR = 1;
  localparam int EOF_CLOSE = 12;
  localparam int EOF_ROWS = 14;
  localparam int REPLAY_START = 4;

  // Haar side timing, from the cycle in which it takes a frame end
  localparam int END_TAKEN = 3;
  localparam int END_CLOSE = 9;
  localparam int END_FREE = 2;

  // Verdict on a row's liveness at one cycle
  typedef enum int {
    ROW_DEAD,
    ROW_LIVE,
    ROW_UNSURE
  } row_state_e;

  class msr_frame;
    int num;
    int tag;
    int width;
    int height;
    int line_period;
    int cut_line;
    int cut_len;
    int pixel[];
    int integral[];
    longint sof_cycle;
    longint eof_cycle;
    int fbase[NUM_SCALES];
    int rows[NUM_SCALES];
    bit whole;
    bit refused[NUM_SCALES];
    longint close_cycle[NUM_SCALES];
    bit close_final[NUM_SCALES];

    function new(int num, int width, int height, int line_period, int cut_line, int cut_len,
                 int seed);
      int state;
      this.num = num;
      this.tag = num % 4;
      this.width = width;
      this.height = height;
      this.line_period = line_period;
      this.cut_line = cut_line;
      this.cut_len = cut_len;
      this.whole = cut_line < 0;
      this.sof_cycle = -1;
      this.eof_cycle = -1;
      foreach (close_cycle[s]) close_cycle[s] = -1;
      pixel = new[width * height];
      integral = new[width * height];
      state = seed;
      foreach (pixel[k]) begin
        state = state * 1103515245 + 12345;
        pixel[k] = (state >>> 16) & 255;
      end
      for (int y = 0; y < height; y++) begin
        for (int x = 0; x < width; x++) begin
          integral[y*width+x] = pixel[y*width+x] + ((x > 0) ? integral[y*width+x-1] : 0)
              + ((y > 0) ? integral[(y-1)*width+x] : 0)
              - ((x > 0 && y > 0) ? integral[(y-1)*width+x-1] : 0);
        end
      end
      for (int s = 0; s < NUM_SCALES; s++) begin
        rows[s] = whole ? (height + s + 1) / (s + 2) : cut_line / (s + 2);
      end
    endfunction

    // A scale that refuses the frame stores none of its rows
    function void refuse(int s);
      refused[s] = 1'b1;
      rows[s] = 0;
    endfunction

    function bit whole_at(int s);
      return whole && !refused[s];
    endfunction

    function int cols(int s);
      return (width + s + 1) / (s + 2);
    endfunction

    function int haar_last(int s);
      return rows[s] - 1;
    endfunction

    // Cycle from which the frame reads as closed, -1 while not known
    function longint closed_from(int s);
      return close_cycle[s];
    endfunction

    // Grid value with the border rule
    function int sii(int s, int u, int v);
      int s0 = s + 2;
      int uc;
      int vc;
      if (u < 0 || v < 0 || rows[s] == 0) return 0;
      uc = (u > cols(s) - 1) ? cols(s) - 1 : u;
      vc = (v > rows[s] - 1) ? rows[s] - 1 : v;
      return integral[((s0 * vc + s0 - 1 > height - 1) ? height - 1 : s0 * vc + s0 - 1) * width
          + ((s0 * uc + s0 - 1 > width - 1) ? width - 1 : s0 * uc + s0 - 1)];
    endfunction

    function logic [2*HAAR_W-1:0] haar(int s, int u, int v);
      int hx;
      int hy;
      if (u < -1 || u > cols(s) - 1 || v < -1 || v > haar_last(s)) return '0;
      hx = (sii(s, u + 1, v + 1) - 2 * sii(s, u, v + 1) + sii(s, u - 1, v + 1)) -
          (sii(s, u + 1, v - 1) - 2 * sii(s, u, v - 1) + sii(s, u - 1, v - 1));
      hy = (sii(s, u + 1, v + 1) - sii(s, u - 1, v + 1)) -
          2 * (sii(s, u + 1, v) - sii(s, u - 1, v)) + (sii(s, u + 1, v - 1) - sii(s, u - 1, v - 1));
      if (hx > 32767 || hx < -32768 || hy > 32767 || hy < -32768) begin
        $display("TEST FAILED: model Haar response out of range at scale %0d (%0d, %0d)", s, u, v);
        $fatal(1);
      end
      return {16'(hy), 16'(hx)};
    endfunction
  endclass

  // One frame end at the Haar side of one scale
  class msr_end;
    msr_frame f;
    longint arrival;
    int pos;
    msr_end displaced;
  endclass

  // Haar side of one scale, cycle by cycle: the queue in front of it with its waiting
  // frame ends, replays, closures and the full rule. It lags the stream and runs on demand.
  class msr_haar_side;
    int s;
    int depth;
    int spare;
    longint now = 0;
    // Arrival cycles of events, and frame ends, not yet simulated
    longint ev_in[$];
    msr_end end_in[$];
    // Queue
    longint held[$];
    bit inflight = 1'b0;
    int pushed = 0;
    int issued = 0;
    msr_end waiting[$];
    // End being taken care of
    msr_end cur = null;
    longint cur_take;
    bit cur_replay;
    bit cur_replayed;
    longint cur_close = -1;
    longint cur_free = -1;
    int newest;
    // Outcomes
    int held_max = 0;
    bit was_full = 1'b0;
    int stops = 0;
    int skips = 0;
    int displacements = 0;
    int refusals = 0;
    int stale_closures = 0;
    msr_frame closed_frames[$];
    longint closed_at[$];
    msr_frame frames_seen[$];
    // Take cycle of each event by its arrival cycle, the rows that pass without data at a
    // closure (first, last, cycle of the first) and the flushed rows that a replay completes
    longint take_of[longint];
    int pass_first[$];
    int pass_last[$];
    longint pass_at[$];
    msr_frame replay_frame[$];
    longint replay_start[$];
    longint replay_done[$];

    function new(int s, int max_width);
      int s0 = s + 2;
      int cols = (max_width + s0 - 1) / s0;
      this.s = s;
      spare = 48;
      depth = 1 << $clog2((cols + 24) / (s0 * s0) + spare);
      newest = 1;
    endfunction

    function void add_event(longint t);
      if (ev_in.size() != 0 && ev_in[$] >= t) return;
      ev_in.push_back(t);
    endfunction

    function void add_end(msr_frame f, longint t);
      msr_end e = new();
      e.f = f;
      e.arrival = t;
      end_in.push_back(e);
    endfunction

    // Frame ends from their token until the Haar side takes them or they are displaced, as
    // counted in cycle t. Every cycle before t must have been simulated.
    function int ends_waiting(longint t);
      run_to(t);
      return waiting.size() + end_in.size();
    endfunction

    function bit busy(longint c);
      return cur != null && c > cur_take && (cur_free < 0 || c < cur_free);
    endfunction

    // True when cycle c takes the oldest waiting end. Every cycle before c must have been
    // simulated.
    function bit takes_end(longint c);
      run_to(c);
      return !busy(c) && waiting.size() != 0 && waiting[0].pos == issued;
    endfunction

    // Newest Haar row once the rows of this frame that come from its events are complete
    function void rows_done(msr_frame f, bit replayed);
      if (f.whole_at(s)) newest = f.fbase[s] + f.rows[s] - 1;
      else if (f.rows[s] > 0) newest = f.fbase[s] + f.rows[s] - (replayed ? 1 : 2);
    endfunction

    function void take_end(msr_end e, longint c, bit full);
      msr_frame f = e.f;
      cur = e;
      cur_take = c;
      cur_replay = !f.whole_at(s) && f.rows[s] > 0 && !full;
      cur_replayed = 1'b0;
      cur_free = -1;
      if (!f.whole_at(s) && f.rows[s] > 0 && full) skips++;
      cur_close = cur_replay ? c + f.cols(s) + 11 : c + 8;
    endfunction

    function void close_current(longint c);
      msr_frame f = cur.f;
      bit stale = 1'b0;
      if (cur.displaced != null) rows_done(cur.displaced.f, 1'b0);
      rows_done(f, cur_replayed);
      pass_first.push_back(newest + 1);
      pass_last.push_back(f.fbase[s] + f.rows[s]);
      pass_at.push_back(c + 1);
      cur_free = c + (f.fbase[s] + f.rows[s] - newest) + 2;
      newest = f.fbase[s] + f.rows[s];
      foreach (frames_seen[k]) begin
        if (frames_seen[k].tag == f.tag && frames_seen[k].num > f.num
            && frames_seen[k].sof_cycle >= 0 && frames_seen[k].sof_cycle + 1 <= c) stale = 1'b1;
      end
      if (stale) stale_closures++;
      closed_frames.push_back(f);
      closed_at.push_back(stale ? -1 : c + 1);
    endfunction

    // Simulate every cycle before t
    function void run_to(longint t);
      while (now < t) begin
        longint c = now;
        bit full = held.size() >= depth - spare || waiting.size() == 4;
        bit is_busy = busy(c);
        bit stored = held.size() != 0;
        bit was_inflight = inflight;
        bit ev_arrive = ev_in.size() != 0 && ev_in[0] == c;
        bit end_arrive = end_in.size() != 0 && end_in[0].arrival == c;
        bit end_at_head = waiting.size() != 0 && waiting[0].pos == issued;
        int ends_waiting = waiting.size();
        if (ev_in.size() != 0 && ev_in[0] < c) begin
          $display("TEST FAILED: Haar side model of scale %0d passed an event at %0d", s, ev_in[0]);
          $fatal(1);
        end
        if (held.size() > held_max) held_max = held.size();
        if (full) was_full = 1'b1;
        inflight = 1'b0;

        // Replay end, or its stop while the queue is full
        if (cur != null && cur_replay && c > cur_take) begin
          if (c == cur_take + cur.f.cols(s) + 1) begin
            cur_replay   = 1'b0;
            cur_replayed = 1'b1;
            replay_frame.push_back(cur.f);
            replay_start.push_back(cur_take + 1);
            replay_done.push_back(c + 6);
          end else if (full) begin
            cur_replay = 1'b0;
            cur_close  = c + 10;
            stops++;
          end
        end
        if (cur != null && c == cur_close) close_current(c);

        // Take from the queue
        if (!is_busy && end_at_head) begin
          take_end(waiting.pop_front(), c, full);
        end else if (!is_busy && stored && !end_at_head) begin
          take_of[held.pop_front()] = c + 1;
          issued++;
          inflight = 1'b1;
        end

        // Arrivals
        if (ev_arrive) begin
          void'(ev_in.pop_front());
          if (!is_busy && !stored && !was_inflight && ends_waiting == 0) begin
            take_of[c] = c;
            pushed++;
            issued++;
          end else begin
            held.push_back(c);
            pushed++;
          end
        end
        if (end_arrive) begin
          msr_end e = end_in.pop_front();
          if (ends_waiting == 0 && !is_busy && !stored && !ev_arrive) begin
            take_end(e, c, full);
          end else if (ends_waiting == 4) begin
            msr_end d = waiting[$];
            e.pos = d.pos;
            e.displaced = d;
            waiting[$] = e;
            displacements++;
            closed_frames.push_back(d.f);
            closed_at.push_back(c + 1);
          end else begin
            e.pos = pushed;
            waiting.push_back(e);
          end
        end
        now++;
      end
    endfunction
  endclass

  class msr_model;
    msr_frame frames[$];
    int next_fbase[NUM_SCALES];
    int replays = 0;
    // Events held back while the Haar side was busy, and the largest delay
    int held = 0;
    longint held_max = 0;
    // Haar side per scale: first free cycle after an end, next cycle for an event, front
    // cycle and take cycle of the last event
    longint haar_free[NUM_SCALES];
    longint haar_next[NUM_SCALES];
    longint haar_front[NUM_SCALES];
    longint haar_take[NUM_SCALES];
    longint start_cycle[longint];
    longint complete_cycle[longint];
    int complete_frame[longint];
    int guard;
    // The Haar sides, and whether their closures and lost flushed rows are applied. The
    // timing above is exact only while no queue fills.
    msr_haar_side sides[NUM_SCALES];
    bit exact_ends = 1'b0;
    // Haar row starts and completions of events, by arrival cycle, for exact mode
    longint note_arrival[NUM_SCALES][$];
    int note_seq[NUM_SCALES][$];
    int note_frame[NUM_SCALES][$];
    int note_offset[NUM_SCALES][$];

    function void add_note(int s, longint arrival, int seq, int frame_num, int offset);
      if (!exact_ends) return;
      note_arrival[s].push_back(arrival);
      note_seq[s].push_back(seq);
      note_frame[s].push_back(frame_num);
      note_offset[s].push_back(offset);
    endfunction

    function new(int guard, int max_width = 320);
      this.guard = guard;
      foreach (sides[s]) sides[s] = new(s, max_width);
      for (int s = 0; s < NUM_SCALES; s++) begin
        next_fbase[s] = 2;
        haar_free[s]  = 0;
        haar_next[s]  = 0;
        haar_front[s] = -1;
        haar_take[s]  = -1;
      end
    endfunction

    function longint key(int s, int ring, int seq);
      return (longint'(s * NUM_RINGS + ring) << 32) + longint'(seq);
    endfunction

    function int ring_rows(int ring);
      return (ring == RING_SII) ? SII_ROWS : HAAR_ROWS;
    endfunction

    // A scale refuses a frame whose start of frame at cycle t finds four frame ends waiting,
    // counted in the cycle after it
    function void add_frame(msr_frame f, longint t);
      for (int s = 0; s < NUM_SCALES; s++) begin
        if (sides[s].ends_waiting(t + 1) >= 4) begin
          f.refuse(s);
          sides[s].refusals++;
        end
        f.fbase[s] = next_fbase[s];
        next_fbase[s] = next_fbase[s] + f.rows[s] + 2;
        sides[s].frames_seen.push_back(f);
      end
      frames.push_back(f);
    endfunction

    function void note_start(int s, int ring, int seq, longint t);
      if (!start_cycle.exists(key(s, ring, seq))) start_cycle[key(s, ring, seq)] = t;
    endfunction

    function void note_complete(int s, int ring, int seq, int frame_num, longint t);
      if (!complete_cycle.exists(key(s, ring, seq))) begin
        complete_cycle[key(s, ring, seq)] = t;
        complete_frame[key(s, ring, seq)] = frame_num;
      end
    endfunction

    // Cycle in which the Haar side takes an event that the sampling side sends at cycle t.
    // Events of one cycle are taken together, and one per cycle after a busy time.
    function longint haar_event(int s, longint t);
      longint taken;
      if (t == haar_front[s]) return haar_take[s];
      if (t >= haar_next[s] && t >= haar_free[s]) taken = t;
      else if (haar_next[s] > haar_free[s]) taken = haar_next[s];
      else taken = haar_free[s] + 1;
      if (taken != t) begin
        held++;
        if (taken - t > held_max) held_max = taken - t;
      end
      haar_front[s] = t;
      haar_take[s]  = taken;
      haar_next[s]  = taken + 1;
      return taken;
    endfunction

    // Row events of one beat, with the store latencies
    function void beat(msr_frame f, int x, int y, longint t);
      for (int s = 0; s < NUM_SCALES; s++) begin
        int s0 = s + 2;
        int v = y / s0;
        bit sampled_col = (x % s0 == s0 - 1) || x == f.width - 1;
        if (f.refused[s]) continue;
        if (y % s0 == s0 - 1 || y == f.height - 1) begin
          if (x == 0) begin
            sides[s].add_event(t + 2);
            if (y == f.height - 1) sides[s].add_event(t + 3);
            add_note(s, t + 2, f.fbase[s] + v - 1, -1, 0);
            if (y == f.height - 1) add_note(s, t + 3, f.fbase[s] + v, -1, 0);
            note_start(s, RING_SII, f.fbase[s] + v, t + 2);
            note_start(s, RING_HAAR, f.fbase[s] + v - 1, haar_event(s, t + 2));
            if (y == f.height - 1) note_start(s, RING_HAAR, f.fbase[s] + v, haar_event(s, t + 3));
          end
          if (sampled_col) begin
            longint taken = haar_event(s, t + 2);
            sides[s].add_event(t + 2);
            if (x == f.width - 1) begin
              add_note(s, t + 2, f.fbase[s] + v - 1, f.num, 5);
              if (y == f.height - 1) add_note(s, t + 2, f.fbase[s] + v, f.num, 6);
              note_complete(s, RING_SII, f.fbase[s] + v, f.num, t + 2);
              note_complete(s, RING_HAAR, f.fbase[s] + v - 1, f.num, taken + 5);
              if (y == f.height - 1) note_complete(s, RING_HAAR, f.fbase[s] + v, f.num, taken + 6);
            end
          end
        end
      end
    endfunction

    // Rows that pass without data at the end of a frame: the SII rows at a fixed time after
    // the end, the Haar rows after the closure
    function void end_rows(msr_frame f, int s, longint t_sii, longint t_close);
      f.close_cycle[s] = t_close;
      for (int seq = f.fbase[s]; seq <= f.fbase[s] + f.rows[s] + 1; seq++) begin
        note_start(s, RING_SII, seq, t_sii);
        note_complete(s, RING_SII, seq, -1, t_sii);
      end
      for (int seq = f.fbase[s] - 1; seq <= f.fbase[s] + f.rows[s]; seq++) begin
        note_start(s, RING_HAAR, seq, t_close + EOF_ROWS - EOF_CLOSE);
        note_complete(s, RING_HAAR, seq, -1, t_close + EOF_ROWS - EOF_CLOSE);
      end
      haar_free[s] = t_close + END_FREE;
    endfunction

    // A cut frame with stored rows replays its last row once the Haar side has taken the
    // frame's events, and closes after it.
    function void end_frame(msr_frame f, longint t);
      f.eof_cycle = t;
      for (int s = 0; s < NUM_SCALES; s++) sides[s].add_end(f, t + END_TAKEN);
      for (int s = 0; s < NUM_SCALES; s++) begin
        longint taken = t + END_TAKEN;
        if (haar_take[s] > taken) taken = haar_take[s];
        if (haar_free[s] > taken) taken = haar_free[s];
        if (f.whole_at(s) || f.rows[s] == 0) begin
          end_rows(f, s, t + EOF_ROWS, taken + END_CLOSE);
        end else begin
          int seq = f.fbase[s] + f.rows[s] - 1;
          longint replay_end = taken + REPLAY_START - END_TAKEN + f.cols(s);
          replays++;
          note_start(s, RING_HAAR, seq, taken + REPLAY_START - END_TAKEN);
          note_complete(s, RING_HAAR, seq, f.num, replay_end + 6);
          end_rows(f, s, t + EOF_ROWS, replay_end + 11);
        end
      end
    endfunction

    // Runs the Haar sides up to cycle t and, in exact mode, applies their closures and the
    // flushed rows that were never replayed
    function void settle(longint t);
      for (int s = 0; s < NUM_SCALES; s++) begin
        sides[s].run_to(t + 1);
        if (!exact_ends) continue;
        while (sides[s].closed_frames.size() != 0) begin
          msr_frame f = sides[s].closed_frames.pop_front();
          f.close_cycle[s] = sides[s].closed_at.pop_front();
          f.close_final[s] = 1'b1;
        end
        while (note_arrival[s].size() != 0 && sides[s].take_of.exists(note_arrival[s][0])) begin
          longint taken = sides[s].take_of[note_arrival[s].pop_front()];
          longint k = key(s, RING_HAAR, note_seq[s].pop_front());
          int frame_num = note_frame[s].pop_front();
          int offset = note_offset[s].pop_front();
          if (frame_num < 0) begin
            start_cycle[k] = taken + offset;
          end else begin
            complete_cycle[k] = taken + offset;
            complete_frame[k] = frame_num;
          end
        end
        while (sides[s].replay_frame.size() != 0) begin
          msr_frame f = sides[s].replay_frame.pop_front();
          longint k = key(s, RING_HAAR, f.fbase[s] + f.rows[s] - 1);
          longint started = sides[s].replay_start.pop_front();
          if (!start_cycle.exists(k) || start_cycle[k] > started) start_cycle[k] = started;
          complete_cycle[k] = sides[s].replay_done.pop_front();
          complete_frame[k] = f.num;
        end
        while (sides[s].pass_first.size() != 0) begin
          int first = sides[s].pass_first.pop_front();
          int last = sides[s].pass_last.pop_front();
          longint at = sides[s].pass_at.pop_front();
          for (int seq = first; seq <= last; seq++) begin
            longint k = key(s, RING_HAAR, seq);
            if (!start_cycle.exists(k) || start_cycle[k] > at + seq - first)
              start_cycle[k] = at + seq - first;
            complete_cycle[k] = at + seq - first;
            complete_frame[k] = -1;
          end
        end
      end
    endfunction

    // Closures of the Haar sides that differ from the timing above, for a run in which no
    // queue fills
    function int closure_mismatches();
      int count = 0;
      for (int s = 0; s < NUM_SCALES; s++) begin
        foreach (sides[s].closed_frames[k]) begin
          msr_frame f = sides[s].closed_frames[k];
          if (f.close_cycle[s] != sides[s].closed_at[k]) begin
            $display("frame %0d scale %0d closes at %0d, Haar side model %0d", f.num, s,
                     f.close_cycle[s], sides[s].closed_at[k]);
            count++;
          end
        end
      end
      return count;
    endfunction

    // The frame a tag names at cycle t, null when none
    function msr_frame frame_at(int tag, longint t);
      msr_frame found = null;
      foreach (frames[k]) begin
        if (frames[k].tag == tag && frames[k].sof_cycle >= 0 && frames[k].sof_cycle <= t) begin
          found = frames[k];
        end
      end
      return found;
    endfunction

    // True when a start of frame of this tag lies within the guard band of t
    function bit tag_unsure(int tag, longint t);
      foreach (frames[k]) begin
        if (frames[k].tag == tag && frames[k].sof_cycle >= 0
            && frames[k].sof_cycle > t - guard && frames[k].sof_cycle < t + guard) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function row_state_e row_state(int s, int ring, int seq, int frame_num, longint t);
      longint k = key(s, ring, seq);
      longint k_next = key(s, ring, seq + ring_rows(ring));
      row_state_e state;
      if (!complete_cycle.exists(k) || complete_frame[k] != frame_num) return ROW_DEAD;
      if (complete_cycle[k] > t + guard) return ROW_DEAD;
      state = (complete_cycle[k] >= t - guard) ? ROW_UNSURE : ROW_LIVE;
      if (start_cycle.exists(k_next)) begin
        if (start_cycle[k_next] <= t - guard) return ROW_DEAD;
        if (start_cycle[k_next] < t + guard) state = ROW_UNSURE;
      end
      return state;
    endfunction
  endclass

endpackage
