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
  localparam int REPLAY_SLACK = 24;

  // Replay of a cut frame's last complete row, per scale
  typedef enum int {
    REPLAY_NONE,
    REPLAY_PENDING,
    REPLAY_DONE,
    REPLAY_STOPPED
  } replay_e;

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
    replay_e replay[NUM_SCALES];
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
      return (eof_cycle < 0 || replay[s] == REPLAY_PENDING) ? -1 : close_cycle[s];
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
    int replay_stops = 0;
    longint start_cycle[longint];
    longint complete_cycle[longint];
    int complete_frame[longint];
    int guard;

    function new(int guard);
      this.guard = guard;
      for (int s = 0; s < NUM_SCALES; s++) next_fbase[s] = 2;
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

    // Row events of one beat, with the store latencies
    function void beat(msr_frame f, int x, int y, longint t);
      for (int s = 0; s < NUM_SCALES; s++) begin
        int s0 = s + 2;
        int v = y / s0;
        if (y % s0 == s0 - 1 || y == f.height - 1) begin
          if (x == 0) begin
            note_start(s, RING_SII, f.fbase[s] + v, t + 2);
            note_start(s, RING_HAAR, f.fbase[s] + v - 1, t + 2);
            if (y == f.height - 1) note_start(s, RING_HAAR, f.fbase[s] + v, t + 3);
          end
          if (x == f.width - 1) begin
            note_complete(s, RING_SII, f.fbase[s] + v, f.num, t + 2);
            note_complete(s, RING_HAAR, f.fbase[s] + v - 1, f.num, t + 7);
            if (y == f.height - 1) note_complete(s, RING_HAAR, f.fbase[s] + v, f.num, t + 8);
          end
        end
      end
    endfunction

    // Rows that pass without data at the end of a frame, t_close being the frame's closure
    // as seen at the watermarks
    function void end_rows(msr_frame f, int s, longint t_close);
      f.close_cycle[s] = t_close;
      for (int seq = f.fbase[s]; seq <= f.fbase[s] + f.rows[s] + 1; seq++) begin
        note_start(s, RING_SII, seq, t_close + EOF_ROWS - EOF_CLOSE);
        note_complete(s, RING_SII, seq, -1, t_close + EOF_ROWS - EOF_CLOSE);
      end
      for (int seq = f.fbase[s] - 1; seq <= f.fbase[s] + f.rows[s]; seq++) begin
        note_start(s, RING_HAAR, seq, t_close + EOF_ROWS - EOF_CLOSE);
        note_complete(s, RING_HAAR, seq, -1, t_close + EOF_ROWS - EOF_CLOSE);
      end
    endfunction

    // A cut frame with stored rows waits for the replay of its last row, which a next
    // frame can still stop
    function void end_frame(msr_frame f, longint t);
      f.eof_cycle = t;
      for (int s = 0; s < NUM_SCALES; s++) begin
        if (f.whole || f.rows[s] == 0) begin
          f.replay[s] = REPLAY_NONE;
          end_rows(f, s, t + EOF_CLOSE);
        end else begin
          f.replay[s] = REPLAY_PENDING;
        end
      end
    endfunction

    // Last cycle of a scale's replay, in which a start of frame no longer stops it
    function longint replay_end(msr_frame f, int s);
      return f.eof_cycle + REPLAY_START + f.cols(s);
    endfunction

    function void replay_done(msr_frame f, int s);
      int seq = f.fbase[s] + f.rows[s] - 1;
      f.replay[s] = REPLAY_DONE;
      replays++;
      note_start(s, RING_HAAR, seq, f.eof_cycle + REPLAY_START);
      note_complete(s, RING_HAAR, seq, f.num, replay_end(f, s) + 6);
      end_rows(f, s, replay_end(f, s) + 11);
    endfunction

    // Start of frame at cycle t: a replay still running stops when the new frame is too
    // narrow to leave it time
    function void start_frame(msr_frame next, longint t);
      foreach (frames[k]) begin
        msr_frame f = frames[k];
        if (f == next) continue;
        for (int s = 0; s < NUM_SCALES; s++) begin
          if (f.replay[s] != REPLAY_PENDING) continue;
          if (t + 1 >= replay_end(f, s) || next.width >= f.cols(s) + REPLAY_SLACK) begin
            replay_done(f, s);
          end else begin
            f.replay[s] = REPLAY_STOPPED;
            replay_stops++;
            if (t + 1 >= f.eof_cycle + REPLAY_START) begin
              note_start(s, RING_HAAR, f.fbase[s] + f.rows[s] - 1, f.eof_cycle + REPLAY_START);
            end
            end_rows(f, s, t + EOF_CLOSE);
          end
        end
      end
    endfunction

    function bit any_pending();
      foreach (frames[k]) begin
        for (int s = 0; s < NUM_SCALES; s++) begin
          if (frames[k].replay[s] == REPLAY_PENDING) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Replays that no start of frame met
    function void settle(longint t);
      foreach (frames[k]) begin
        for (int s = 0; s < NUM_SCALES; s++) begin
          if (frames[k].replay[s] == REPLAY_PENDING && t > replay_end(frames[k], s)) begin
            replay_done(frames[k], s);
          end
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
