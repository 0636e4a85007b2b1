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
    longint close_cycle[NUM_SCALES];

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

    function new(int guard);
      this.guard = guard;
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

    function void add_frame(msr_frame f);
      for (int s = 0; s < NUM_SCALES; s++) begin
        f.fbase[s] = next_fbase[s];
        next_fbase[s] = next_fbase[s] + f.rows[s] + 2;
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
        if (y % s0 == s0 - 1 || y == f.height - 1) begin
          if (x == 0) begin
            note_start(s, RING_SII, f.fbase[s] + v, t + 2);
            note_start(s, RING_HAAR, f.fbase[s] + v - 1, haar_event(s, t + 2));
            if (y == f.height - 1) note_start(s, RING_HAAR, f.fbase[s] + v, haar_event(s, t + 3));
          end
          if (sampled_col) begin
            longint taken = haar_event(s, t + 2);
            if (x == f.width - 1) begin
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
      for (int s = 0; s < NUM_SCALES; s++) begin
        longint taken = t + END_TAKEN;
        if (haar_take[s] > taken) taken = haar_take[s];
        if (haar_free[s] > taken) taken = haar_free[s];
        if (f.whole || f.rows[s] == 0) begin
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
