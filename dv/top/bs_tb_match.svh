// Previous-frame matching: match rings, entries against the model, MATCH_DONE

localparam int MATCH_BYTES = 16;
localparam int MATCH_FLAG_FOUND = 0;
localparam int MATCH_FLAG_RATIO = 1;
localparam int MATCH_FLAG_NO_PREV = 2;
localparam int MATCH_FLAG_PREV_CUT = 3;
localparam int MATCH_FLAG_CAPPED = 4;

class bs_tb_match_entry;
  int stream;
  longint unsigned addr;
  byte unsigned bytes[MATCH_BYTES];
  longint unsigned w_cycle;
  longint unsigned b_cycle;
  bit acked;
  bit failed;
  bit popped;
  // Entries the model's walk visited, for the entries of the model
  int visits = -1;

  function int unsigned field(int offset, int size);
    int unsigned value = 0;
    for (int i = size - 1; i >= 0; i--) value = (value << 8) | bytes[offset+i];
    return value;
  endfunction

  function int record_index();
    return int'(field(0, 2));
  endfunction
  function int frame_num();
    return int'(field(2, 2));
  endfunction
  function int best_index();
    return int'(field(4, 2));
  endfunction
  function int flags();
    return int'(bytes[6]);
  endfunction
  function bit flag(int bit_index);
    return bytes[6][bit_index];
  endfunction
  function int candidates();
    return int'(bytes[7]);
  endfunction
  function int unsigned best_dist();
    return field(8, 4);
  endfunction
  function int unsigned second_dist();
    return field(12, 4);
  endfunction

  function string hex();
    string text = "";
    foreach (bytes[i]) text = {text, $sformatf("%02x", bytes[i])};
    return text;
  endfunction

  function string sprint();
    return $sformatf(
        "stream %0d record %0d frame %0d best %0d flags %05b candidates %0d dist %0h %0h",
        stream,
        record_index(),
        frame_num(),
        best_index(),
        flags(),
        candidates(),
        best_dist(),
        second_dist()
    );
  endfunction
endclass

// A committed record with the settings of its frame
class bs_tb_match_record;
  bs_tb_record record;
  int ring_index;
  int generation;
  bs_tb_stream_cfg cfg;
  longint unsigned cycle;
endclass

// A frame sent to an enabled stream, in the order the block numbers them
class bs_tb_match_frame;
  int frame_num;
  int order;
  int generation;
  bs_tb_stream_cfg cfg;
  // Cycle of the first statistics snapshot that counted it done, and of the one before
  longint unsigned done_seen;
  longint unsigned before_done;
  bit done;
endclass

// One MATCH_DONE seen by the handler: the cycle of its clear, and the entries that were
// written or dropped by the reads that followed
class bs_tb_match_done;
  longint unsigned cleared;
  longint unsigned resolved;
endclass

// Counts of one ring since it took effect, for the placement of records and entries
class bs_tb_match_ring_count;
  string key;
  int issued;
  int acked;
endclass

class bs_tb_match_scoreboard;
  bs_tb_build_t build;
  bs_tb_regs regs;
  bs_tb_axi_mem mem;
  bs_tb_scoreboard scoreboard;
  virtual bs_tb_sys_if sys;

  // Every stream configured with +match gets matching with the default settings
  bit force_on;
  bit used[4];
  int generation[4];
  int resets;

  // Frames, committed records and the settings of each
  bs_tb_match_frame frames[4][int];
  bs_tb_match_frame frame_order[4][$];
  bs_tb_match_record committed[4][$];
  int matching_commits[4];
  bs_tb_match_ring_count record_ring[4];

  // Match rings and record rings as configured, the newest last, the entry in each slot,
  // entries acknowledged in order
  bs_tb_stream_cfg match_rings[4][$];
  bs_tb_stream_cfg record_rings[4][$];
  int match_order[4][$];
  int record_order[4][$];
  int configured;
  // Settings of each match ring epoch, learnt when an arm is taken. The epoch steps only
  // when an arm moves the match ring or changes its size.
  bs_tb_stream_cfg epoch_cfg[4][4];
  longint unsigned placed_base[4];
  int unsigned placed_size[4];
  int placed_epoch[4];
  bs_tb_match_ring_count match_ring[4];
  bs_tb_match_entry slots[longint unsigned];
  bs_tb_match_entry burst_entry[bs_tb_axi_burst];
  bs_tb_match_entry written[4][$];
  bs_tb_match_entry received[4][$];
  int failed_entries[4];
  // An error response stopped the producer index, so later entries are not placed by it
  bit halted_seen[4];
  bit bus_seen[4];
  int overwrites;

  // Firmware side of the match ring
  bit drain[4];
  bit known[4];
  int ring_epoch[4];
  int consumer[4];
  bs_tb_match_ring_count consumed_ring[4];
  int interval = 1000;
  // Streams whose MATCH_DONE the test handles itself
  bit manual[4];
  bs_tb_match_done dones[4][$];
  longint unsigned last_snapshot[4];
  int unsigned frames_seen[4];

  // Drop reasons a test provokes
  bit allow_full[4];
  bit allow_window[4];
  // Entries checked over the whole test, over every reset
  int checked[4];
  int found[4];
  int flagged[4][5];
  int segments_checked;
  bs_tb_match_entry expected[4][$];
  int expected_not_stored[4];

  function new(bs_tb_build_t build, bs_tb_regs regs, bs_tb_axi_mem mem,
               bs_tb_scoreboard scoreboard, virtual bs_tb_sys_if sys);
    this.build = build;
    this.regs = regs;
    this.mem = mem;
    this.scoreboard = scoreboard;
    this.sys = sys;
    force_on = $test$plusargs("match");
    void'($value$plusargs("match_interval=%d", interval));
    foreach (drain[k]) drain[k] = 1'b1;
    clear();
  endfunction

  function void clear();
    foreach (frames[k]) begin
      frames[k].delete();
      frame_order[k].delete();
      committed[k].delete();
      matching_commits[k] = 0;
      record_ring[k] = null;
      match_ring[k] = null;
      consumed_ring[k] = null;
      written[k].delete();
      received[k].delete();
      failed_entries[k] = 0;
      halted_seen[k] = 1'b0;
      bus_seen[k] = 1'b0;
      known[k] = 1'b0;
      dones[k].delete();
      last_snapshot[k] = 0;
      frames_seen[k] = 0;
      expected[k].delete();
      expected_not_stored[k] = 0;
      placed_base[k] = 0;
      placed_size[k] = 0;
      placed_epoch[k] = 0;
    end
    slots.delete();
    burst_entry.delete();
  endfunction

  function bit any_used();
    foreach (used[k]) if (used[k]) return 1'b1;
    return 1'b0;
  endfunction

  // Settings about to be written: +match turns matching on with the match ring right
  // behind the record ring, and the window grows to hold it when it fitted the ring.
  // +match_shift, +match_radius and +match_visit change the default walk.
  function void prepare(int stream, bs_tb_stream_cfg setting, bit arm);
    if (force_on && !setting.match_en) begin
      setting.match_en = 1'b1;
      void'($value$plusargs("match_shift=%d", setting.match_shift));
      void'($value$plusargs("match_radius=%d", setting.match_radius));
      void'($value$plusargs("match_visit=%d", setting.match_visit));
      place(setting);
    end
    configured++;
    if (setting.match_en) begin
      used[stream] = 1'b1;
      regs.match_regs = 1'b1;
      match_rings[stream].push_back(setting.copy());
      match_order[stream].push_back(configured);
    end
    record_rings[stream].push_back(setting.copy());
    record_order[stream].push_back(configured);
    if (arm) generation[stream]++;
  endfunction

  static function void place(bs_tb_stream_cfg setting);
    longint unsigned ring_end = 64'(setting.ring_base) + 64'(setting.ring_size) * REC_BYTES;
    bit fitted = (64'(setting.win_base) == 64'(setting.ring_base)) &&
        (64'(setting.win_limit) == ring_end);
    setting.match_base = 40'((ring_end + 15) & ~64'hF);
    if (fitted) setting.win_limit = setting.match_base + 40'(setting.match_size * MATCH_BYTES);
  endfunction

  // An arm taken lifts a bus error halt, and the producer index goes on from the entries
  // that were acknowledged. The match ring is the one in the shadow registers at the arm,
  // which a set with matching off leaves as an earlier set wrote it.
  function void arm_taken(int stream, bs_tb_stream_cfg armed, longint unsigned match_base,
                          int unsigned match_size);
    if (match_base != placed_base[stream] || match_size != placed_size[stream]) begin
      placed_base[stream]  = match_base;
      placed_size[stream]  = match_size;
      placed_epoch[stream] = (placed_epoch[stream] + 1) % 4;
    end
    epoch_cfg[stream][placed_epoch[stream]] = armed;
    if (!halted_seen[stream]) return;
    halted_seen[stream] = 1'b0;
    if (match_ring[stream] != null) match_ring[stream].issued = match_ring[stream].acked;
  endfunction

  // A frame the camera sends, numbered as the block numbers it
  function void note_frame(int stream, int frame_num, bs_tb_stream_cfg setting);
    bs_tb_match_frame frame = new();
    frame.frame_num = frame_num % 65536;
    frame.order = frame_order[stream].size();
    frame.generation = generation[stream];
    frame.cfg = setting.copy();
    frames[stream][frame.frame_num] = frame;
    frame_order[stream].push_back(frame);
  endfunction

  function bit ring_key_changed(ref bs_tb_match_ring_count count, input string key);
    if (count != null && count.key == key) return 1'b0;
    count = new();
    count.key = key;
    return 1'b1;
  endfunction

  // A record whose responses all returned OKAY: the producer index advanced over it
  function void on_commit(bs_tb_record record, bs_tb_stream_cfg ring);
    bs_tb_match_record item = new();
    int stream = record.stream;
    int slot;
    if (ring == null || !used[stream]) return;
    if (frames[stream].exists(record.frame_num())) ring = frames[stream][record.frame_num()].cfg;
    void'(ring_key_changed(record_ring[stream], $sformatf("%h/%0d", ring.ring_base, ring.ring_size)));
    slot = int'((record.addr - 64'(ring.ring_base)) / REC_BYTES);
    if (slot != record_ring[stream].acked % int'(ring.ring_size))
      bs_tb_log::error($sformatf("stream %0d record committed at slot %0d, ring order gives %0d: %s",
                                 stream, slot, record_ring[stream].acked % int'(ring.ring_size),
                                 record.sprint()));
    item.record = record;
    item.ring_index = record_ring[stream].acked % (2 * int'(ring.ring_size));
    item.cycle = sys.cycle;
    record_ring[stream].acked++;
    if (!frames[stream].exists(record.frame_num())) begin
      bs_tb_log::error($sformatf("stream %0d record of frame %0d that no camera sent: %s", stream,
                                 record.frame_num(), record.sprint()));
      return;
    end
    item.generation = frames[stream][record.frame_num()].generation;
    item.cfg = frames[stream][record.frame_num()].cfg;
    committed[stream].push_back(item);
    if (item.cfg.match_en) matching_commits[stream]++;
  endfunction

  function bs_tb_stream_cfg match_ring_of(int stream, longint unsigned addr);
    for (int i = match_rings[stream].size() - 1; i >= 0; i--) begin
      bs_tb_stream_cfg ring = match_rings[stream][i];
      if (addr >= 64'(ring.match_base) &&
          addr < 64'(ring.match_base) + 64'(ring.match_size) * MATCH_BYTES)
        return ring;
    end
    return null;
  endfunction

  // Bursts into a match ring are entries, every other burst is left to the record scoreboard.
  // Rings of settings that follow each other can overlap while the old ones drain, so an
  // entry is a single beat inside the match ring of the settings of the frame it names.
  // Without such a frame, the newest ring that holds the address decides.
  function bit claims(bs_tb_axi_burst burst);
    int stream = burst.id;
    int number = int'(burst.data[0][31:16]);
    int match_newest = -1;
    int record_newest = -1;
    if (stream >= build.num_streams || burst.len != 0) return 1'b0;
    if (frames[stream].exists(number)) begin
      bs_tb_stream_cfg ring = frames[stream][number].cfg;
      return ring.match_en && burst.addr >= 64'(ring.match_base) &&
          burst.addr < 64'(ring.match_base) + 64'(ring.match_size) * MATCH_BYTES;
    end
    foreach (match_rings[stream][i]) begin
      bs_tb_stream_cfg ring = match_rings[stream][i];
      if (burst.addr >= 64'(ring.match_base) &&
          burst.addr < 64'(ring.match_base) + 64'(ring.match_size) * MATCH_BYTES)
        match_newest = match_order[stream][i];
    end
    foreach (record_rings[stream][i]) begin
      if (record_rings[stream][i].in_ring(burst.addr)) record_newest = record_order[stream][i];
    end
    return match_newest > record_newest;
  endfunction

  // The match ring of an entry is that of its record's settings, because a ring that keeps
  // its base under new settings may still take entries of the old ones
  function void on_burst(bs_tb_axi_burst burst);
    int stream = burst.id;
    bs_tb_stream_cfg ring = match_ring_of(stream, burst.addr);
    bs_tb_match_entry entry = new();
    longint unsigned place_addr;
    int number = int'(burst.data[0][31:16]);
    if (frames[stream].exists(number) && frames[stream][number].cfg.match_en)
      ring = frames[stream][number].cfg;
    if (ring_key_changed(match_ring[stream], $sformatf("%h/%0d", ring.match_base, ring.match_size)))
      bs_tb_log::debug($sformatf("stream %0d entries go to match ring %h", stream, ring.match_base));
    if (burst.len != 0)
      bs_tb_log::error($sformatf("stream %0d match entry burst of %0d beats at %h", stream,
                                 burst.len + 1, burst.addr));
    if (burst.addr < 64'(ring.win_base) || burst.addr + MATCH_BYTES > 64'(ring.win_limit))
      bs_tb_log::error($sformatf("stream %0d match entry at %h outside window %h..%h", stream,
                                 burst.addr, ring.win_base, ring.win_limit));

    // After an error response the producer index stops, so only earlier entries are placed
    if (scoreboard.halted[stream]) halted_seen[stream] = 1'b1;
    place_addr = 64'(ring.match_base) +
        64'((match_ring[stream].issued % int'(ring.match_size)) * MATCH_BYTES);
    if (!halted_seen[stream] && burst.addr != place_addr)
      bs_tb_log::error($sformatf("stream %0d match entry at %h, producer order gives %h", stream,
                                 burst.addr, place_addr));
    match_ring[stream].issued++;

    entry.stream = stream;
    entry.addr = burst.addr;
    entry.w_cycle = burst.w_cycle;
    for (int b = 0; b < MATCH_BYTES; b++) entry.bytes[b] = burst.data[0][8*b+:8];
    if (slots.exists(burst.addr) && slots[burst.addr].acked && !slots[burst.addr].popped &&
        drain[stream]) begin
      overwrites++;
      bs_tb_log::error($sformatf("stream %0d match slot %h overwritten before software read it",
                                 stream, burst.addr));
    end
    if (burst.resp != 2'b00 || scoreboard.halted[stream]) entry.failed = 1'b1;
    if (burst.resp != 2'b00) begin
      scoreboard.halted[stream] = 1'b1;
      halted_seen[stream] = 1'b1;
      bus_seen[stream] = 1'b1;
    end
    burst_entry[burst] = entry;
    bs_tb_log::debug({"match entry ", entry.sprint()});
  endfunction

  function void on_response(bs_tb_axi_burst burst);
    bs_tb_match_entry entry;
    if (!burst_entry.exists(burst)) return;
    entry = burst_entry[burst];
    burst_entry.delete(burst);
    entry.b_cycle = sys.cycle;
    if (burst.resp != 2'b00) entry.failed = 1'b1;
    if (entry.failed) begin
      failed_entries[entry.stream]++;
      return;
    end
    entry.acked = 1'b1;
    match_ring[entry.stream].acked++;
    slots[entry.addr] = entry;
    written[entry.stream].push_back(entry);
  endfunction

  // Reset of the block: what was written so far is judged, queries still waiting are lost
  function void reset();
    resets++;
    foreach (used[k]) if (used[k]) judge(k, 1'b0, null);
    clear();
  endfunction

  // Matching

  // Expected entries of a stream, in ring order, from the committed records. Each frame
  // done goes in right behind the last record of its frame, and never ahead of the frame
  // done before it, because the block raises it only after that record is counted.
  function bit predict(int stream, output bs_tb_match_entry entries[$], output int not_stored);
    entries.delete();
    not_stored = 0;
`ifdef BS_TB_MATCH_TLM
    begin
      bs_tlm_match_pkg::bs_tlm_match model = new(build.match_pts);
      int last_frame = -1;
      int last_of[int];
      int setting = 0;
      int last_generation = -1;
      foreach (committed[stream][i]) last_of[committed[stream][i].record.frame_num()] = i;
      foreach (frame_order[stream][f])
        if (frame_order[stream][f].frame_num > last_frame)
          last_frame = frame_order[stream][f].frame_num;
      begin
        int next_done = 0;
        foreach (committed[stream][i]) begin
          bs_tb_match_record item = committed[stream][i];
          bs_tlm_match_pkg::bs_tlm_match_rec rec = new();
          rec.ring_idx = item.ring_index;
          rec.frame_num = item.record.frame_num();
          rec.x = item.record.x();
          rec.y = item.record.y();
          rec.lap = item.record.flags() & 1;
          for (int c = 0; c < 64; c++) rec.desc[c] = shortint'(item.record.descriptor(c));
          // The model compares epochs modulo 4, so it gets a count of the settings changes
          // in ring order instead of the arm count. Records of two settings never
          // interleave in the ring, so frames n - 1 and n get the same count exactly when no
          // arm was taken between them, however many arms that was.
          if (item.generation != last_generation) begin
            setting++;
            last_generation = item.generation;
          end
          rec.epoch = setting;
          rec.set.enable = item.cfg.match_en;
          rec.set.sign = item.cfg.match_sign;
          rec.set.shift = item.cfg.match_shift;
          rec.set.radius = item.cfg.match_radius;
          rec.set.visit_max = item.cfg.match_visit;
          rec.set.ratio = item.cfg.match_ratio;
          void'(model.commit(rec));
          while (next_done <= last_frame &&
                 (!last_of.exists(next_done) || last_of[next_done] <= i)) begin
            model.frame_done(next_done);
            next_done++;
          end
        end
        while (next_done <= last_frame) begin
          model.frame_done(next_done);
          next_done++;
        end
      end
      foreach (model.errors[e]) bs_tb_log::error({"matcher model: ", model.errors[e]});
      foreach (model.out[i]) begin
        bs_tb_match_entry entry = new();
        logic [127:0] value = 128'(model.out[i].entry);
        entry.stream = stream;
        for (int b = 0; b < MATCH_BYTES; b++) entry.bytes[b] = value[8*b+:8];
        entry.visits = model.out[i].visits;
        entries.push_back(entry);
      end
      not_stored = model.not_stored;
    end
    return 1'b1;
`else
    bs_tb_log::error("matching is on, but the matcher model is not in this build");
    return 1'b0;
`endif
  endfunction

  // int8 form of a component, rounded half up and saturated
  static function int reduce(int c16);
    int c8 = (c16 + 64) >>> 7;
    return c8 > 127 ? 127 : (c8 < -128 ? -128 : c8);
  endfunction

  static function int unsigned distance(bs_tb_record a, bs_tb_record b);
    int unsigned sum = 0;
    for (int c = 0; c < 64; c++) begin
      int d = reduce(a.descriptor(c)) - reduce(b.descriptor(c));
      sum += int'(d * d);
    end
    return sum;
  endfunction

  // The rules of the entry layout that need no walk: the entry's own record, the flags
  // against the counts and distances, NO_PREV and PREV_CUT from the committed records, and
  // the best match's position, sign and distance
  function void check_rules(int stream);
    bs_tb_match_record by_key[string];
    int key_count[string];
    int ambiguous = 0;
    int matching_of[int];
    int generation_of[int];
    int errors_before = bs_tb_log::errors;
    foreach (committed[stream][i]) begin
      bs_tb_match_record item = committed[stream][i];
      int number = item.record.frame_num();
      string key = $sformatf("%0d/%0d", number, item.ring_index);
      by_key[key] = item;
      key_count[key] = key_count.exists(key) ? key_count[key] + 1 : 1;
      if (item.cfg.match_en) begin
        if (!matching_of.exists(number)) matching_of[number] = 0;
        matching_of[number]++;
        generation_of[number] = item.generation;
      end
    end
    foreach (written[stream][i]) begin
      bs_tb_match_entry entry = written[stream][i];
      string where = entry.sprint();
      string key = $sformatf("%0d/%0d", entry.frame_num(), entry.record_index());
      bs_tb_match_record own;
      bit no_prev;
      bit found_flag = entry.flag(MATCH_FLAG_FOUND);
      int previous = entry.frame_num() - 1;
      if (bs_tb_log::errors - errors_before > 10) break;
      if (!by_key.exists(key)) begin
        bs_tb_log::error({"match entry of no committed record: ", where});
        continue;
      end
      own = by_key[key];
      if (!own.cfg.match_en)
        bs_tb_log::error({"match entry of a record whose settings have matching off: ", where});
      if ((entry.flags() & 8'hE0) != 0) bs_tb_log::error({"match entry flag bits 7:5 set: ", where});
      no_prev = !matching_of.exists(previous) || generation_of[previous] != own.generation;
      if (entry.flag(MATCH_FLAG_NO_PREV) != no_prev)
        bs_tb_log::error($sformatf("match entry NO_PREV %0d, the committed records give %0d: %s",
                                   entry.flag(MATCH_FLAG_NO_PREV), no_prev, where));
      if (!no_prev && entry.flag(MATCH_FLAG_PREV_CUT) != (matching_of[previous] > build.match_pts))
        bs_tb_log::error($sformatf("match entry PREV_CUT %0d with %0d records in the previous frame: %s",
                                   entry.flag(MATCH_FLAG_PREV_CUT), matching_of[previous], where));
      if (no_prev && (found_flag || entry.candidates() != 0 || entry.flag(MATCH_FLAG_CAPPED)))
        bs_tb_log::error({"match entry without a previous frame has a walk: ", where});
      if (found_flag != (entry.candidates() != 0) || found_flag != (entry.best_dist() != 32'hFFFF_FFFF))
        bs_tb_log::error({"match entry FOUND, candidates and best distance disagree: ", where});
      if ((entry.candidates() >= 2) != (entry.second_dist() != 32'hFFFF_FFFF))
        bs_tb_log::error({"match entry candidates and second distance disagree: ", where});
      if (!found_flag) begin
        if (entry.best_index() != 0 || entry.flag(MATCH_FLAG_RATIO))
          bs_tb_log::error({"match entry without a match names one: ", where});
        continue;
      end
      if (entry.best_dist() > entry.second_dist())
        bs_tb_log::error({"match entry best distance above the second: ", where});
      if (entry.flag(MATCH_FLAG_RATIO) != (entry.second_dist() == 32'hFFFF_FFFF ||
          64'(entry.best_dist()) * 256 < 64'(entry.second_dist()) * 64'(own.cfg.match_ratio)))
        bs_tb_log::error({"match entry RATIO not as the distances give: ", where});

      // The best match is a record of the previous frame within the radius
      begin
        string best_key = $sformatf("%0d/%0d", previous, entry.best_index());
        bs_tb_match_record best;
        longint dx;
        longint dy;
        longint reach = 16 * longint'(own.cfg.match_radius);
        if (!by_key.exists(best_key)) begin
          bs_tb_log::error({"match entry names no record of the previous frame: ", where});
          continue;
        end

        // A frame with more records than its ring has indices holds a ring index twice, and
        // the two keys no longer name one record. The model's comparison still checks it.
        if (key_count[key] > 1 || key_count[best_key] > 1) begin
          ambiguous++;
          continue;
        end
        best = by_key[best_key];
        dx = longint'(best.record.x()) - longint'(own.record.x());
        dy = longint'(best.record.y()) - longint'(own.record.y());
        if (dx * dx + dy * dy > reach * reach)
          bs_tb_log::error($sformatf("match entry best match %0d, %0d (12.4) away, radius %0d: %s",
                                     dx, dy, own.cfg.match_radius, where));
        if (own.cfg.match_sign && ((best.record.flags() ^ own.record.flags()) & 1))
          bs_tb_log::error({"match entry best match of the other sign: ", where});
        if (distance(own.record, best.record) != entry.best_dist())
          bs_tb_log::error($sformatf("match entry best distance %0h, the two records give %0h: %s",
                                     entry.best_dist(), distance(own.record, best.record), where));
      end
    end
    if (ambiguous > 0)
      bs_tb_log::info($sformatf("stream %0d: best match position and distance not checked for %0d entries whose ring index repeats within a frame",
                                stream, ambiguous));
  endfunction

  // Entries written against the model's: every written entry is the model's entry of its
  // record, in ring order, and the model's entries that were not written were dropped
  function void judge(int stream, bit final_check, bs_tb_stats stats);
    bs_tb_match_entry model_entries[$];
    int not_stored;
    int j = 0;
    int skipped = 0;
    int shown = 0;
    int found_count = 0;
    check_rules(stream);
    if (!predict(stream, model_entries, not_stored)) return;
    expected[stream] = model_entries;
    expected_not_stored[stream] = not_stored;
    segments_checked++;
    foreach (written[stream][i]) begin
      bs_tb_match_entry entry = written[stream][i];
      bit same = 1'b1;
      while (j < model_entries.size() &&
             (model_entries[j].record_index() != entry.record_index() ||
              model_entries[j].frame_num() != entry.frame_num())) begin
        j++;
        skipped++;
      end
      if (j == model_entries.size()) begin
        bs_tb_log::error({"match entry the model does not predict at this place: ", entry.sprint()});
        continue;
      end
      foreach (entry.bytes[b]) if (entry.bytes[b] != model_entries[j].bytes[b]) same = 1'b0;
      if (!same) begin
        bs_tb_log::error({"match entry differs from the model: ", entry.sprint()});
        bs_tb_log::info({"  seen  ", entry.hex()});
        bs_tb_log::info({"  model ", model_entries[j].hex(), " ", model_entries[j].sprint()});
        shown++;
      end
      checked[stream]++;
      if (entry.flag(MATCH_FLAG_FOUND)) begin
        found[stream]++;
        found_count++;
      end
      for (int f = 0; f < 5; f++) if (entry.flag(f)) flagged[stream][f]++;
      j++;
    end
    bs_tb_log::info($sformatf(
                    "stream %0d matching: %0d records committed, model %0d entries and %0d not stored, %0d written, %0d of the model's skipped before the last written",
                    stream,
                    committed[stream].size(),
                    model_entries.size(),
                    not_stored,
                    written[stream].size(),
                    skipped
                    ));
    if (!final_check) return;

    // Statistics against the model, once everything has settled
    skipped += model_entries.size() - j;
    if (stats == null) begin
      bs_tb_log::error($sformatf("stream %0d match statistics were never read", stream));
      return;
    end
    if (stats.match_entries != written[stream].size())
      bs_tb_log::error($sformatf("stream %0d STAT_MATCH_ENTRIES %0d, entries acknowledged %0d",
                                 stream, stats.match_entries, written[stream].size()));
    if (stats.match_found != found_count)
      bs_tb_log::error($sformatf("stream %0d STAT_MATCH_FOUND %0d, entries with FOUND %0d", stream,
                                 stats.match_found, found_count));
    if (stats.match_not_stored != not_stored)
      bs_tb_log::error($sformatf("stream %0d STAT_MATCH_NOT_STORED %0d, model %0d", stream,
                                 stats.match_not_stored, not_stored));
    if (stats.match_dropped() != skipped)
      bs_tb_log::error($sformatf(
                       "stream %0d: %0d entries of the model not written, drops counted %0d (full %0d, window %0d, bus %0d)",
                       stream,
                       skipped,
                       stats.match_dropped(),
                       stats.match_drop_full,
                       stats.match_drop_window,
                       stats.match_drop_bus
                       ));
    if (stats.match_drop_full != 0 && !allow_full[stream])
      bs_tb_log::error($sformatf("stream %0d dropped %0d entries to a full match ring", stream,
                                 stats.match_drop_full));
    if (stats.match_drop_window != 0 && !allow_window[stream])
      bs_tb_log::error($sformatf("stream %0d dropped %0d entries outside its window", stream,
                                 stats.match_drop_window));
    if (stats.match_drop_bus != 0 && !bus_seen[stream] && scoreboard.failed_records[stream] == 0)
      bs_tb_log::error($sformatf("stream %0d dropped %0d entries for a bus error it never had",
                                 stream, stats.match_drop_bus));
    if (drain[stream] && received[stream].size() != written[stream].size())
      bs_tb_log::error($sformatf("stream %0d: software took %0d of %0d match entries", stream,
                                 received[stream].size(), written[stream].size()));
    check_done(stream, model_entries);
  endfunction

  // Entries of the model up to the last one of a record of the frame or an older frame
  function int covering(bs_tb_match_entry model_entries[$], int order, int stream);
    int count = 0;
    foreach (model_entries[i]) begin
      int number = model_entries[i].frame_num();
      if (frames[stream].exists(number) && frames[stream][number].order <= order) count = i + 1;
    end
    return count;
  endfunction

  // After the frame done of every matching frame, some MATCH_DONE cleared after the
  // snapshot that last counted the frame not done must be followed by entries covering it
  function void check_done(int stream, bs_tb_match_entry model_entries[$]);
    int enabled_order = 0;
    int missed = 0;
    int covered = 0;
    foreach (frame_order[stream][i]) begin
      bs_tb_match_frame frame = frame_order[stream][i];
      int need;
      bit seen = 1'b0;
      if (!frame.cfg.enable) continue;
      enabled_order++;
      if (!frame.cfg.match_en) continue;
      if (!frame.done) begin
        bs_tb_log::error($sformatf("stream %0d frame %0d never counted done by STAT_FRAMES",
                                   stream, frame.frame_num));
        continue;
      end
      need = covering(model_entries, frame.order, stream);
      foreach (dones[stream][d]) begin
        if (dones[stream][d].cleared > frame.before_done && dones[stream][d].resolved >= need) begin
          seen = 1'b1;
          break;
        end
      end
      if (seen) covered++;
      else begin
        missed++;
        bs_tb_log::error($sformatf(
                         "stream %0d frame %0d: no MATCH_DONE after its frame done with its %0d entries resolved (done counted by the snapshot of cycle %0d, the one before at %0d)",
                         stream,
                         frame.frame_num,
                         need,
                         frame.done_seen,
                         frame.before_done
                         ));
        foreach (dones[stream][d])
          bs_tb_log::info($sformatf("  MATCH_DONE cleared at cycle %0d, %0d entries resolved",
                                    dones[stream][d].cleared, dones[stream][d].resolved));
      end
    end
    bs_tb_log::info($sformatf("stream %0d MATCH_DONE: %0d frames covered, %0d seen by the handler",
                              stream, covered, dones[stream].size()));
  endfunction

  // Firmware

  task run();
    forever begin
      repeat ((interval + 49) / 50) #500;
      @(negedge sys.clk);
      if (sys.rst_n !== 1'b1) continue;
      for (int k = 0; k < build.num_streams; k++) begin
        if (used[k] && !manual[k]) service(k);
      end
    end
  endtask

  // One pass of the handler: MATCH_DONE, the statistics snapshot, then the match ring
  task service(int stream);
    logic [31:0] status;
    int started = resets;
    bs_tb_match_done done = null;
    int written_before;
    if (!regs.match_regs) return;
    regs.sread(stream, SREG_IRQ_STATUS, status);
    if (resets != started || sys.rst_n !== 1'b1) return;
    if (status[IRQ_MATCH_DONE]) begin
      done = new();
      regs.swrite(stream, SREG_IRQ_STATUS, 32'(1 << IRQ_MATCH_DONE));
      done.cleared = sys.cycle;
      prod_count(stream, written_before);
    end
    snapshot(stream, done, written_before);
    if (resets != started) return;
    if (drain[stream]) bs_match_pop(stream);
  endtask

  // Entries written by the producer index read now, from the entries acknowledged so far
  task prod_count(int stream, output int count);
    logic [31:0] prod;
    bs_tb_stream_cfg ring;
    int in_ring;
    int lag;
    int modulus;
    regs.sread(stream, SREG_MATCH_PROD, prod);
    count = written[stream].size();
    ring = epoch_cfg[stream][prod[17:16]];
    if (ring == null) return;

    // A ring that took no entry yet holds none of those acknowledged
    if (match_ring[stream] != null &&
        match_ring[stream].key == $sformatf("%h/%0d", ring.match_base, ring.match_size))
      in_ring = match_ring[stream].acked;
    else in_ring = 0;
    modulus = 2 * int'(ring.match_size);
    lag = (in_ring - int'(prod[15:0]) + 2 * modulus) % modulus;
    if (lag > 4) begin
      bs_tb_log::error($sformatf("stream %0d MATCH_PROD %h, %0d entries acknowledged in the ring",
                                 stream, prod, in_ring));
      return;
    end
    count -= lag;
  endtask

  // Frames done and drops from one snapshot, taken as bs_stream_stats takes it
  task snapshot(int stream, bs_tb_match_done done, int written_before);
    logic [31:0] value;
    logic [31:0] match_value[NUM_MATCH_STATS];
    longint unsigned taken;
    int unsigned frames_done;
    int unsigned dropped;
    int started = resets;
    regs.stats_lock.get(1);
    taken = sys.cycle;
    regs.sread(stream, SREG_STAT_CANDIDATES, value);
    regs.sread(stream, SREG_STAT_LAST, value);
    frames_done = value;
    for (int i = 0; i < NUM_MATCH_STATS; i++)
      regs.sread(stream, SREG_STAT_MATCH_FIRST + 4 * i, match_value[i]);
    if (regs.cleared[stream] != null) begin
      frames_done += regs.cleared[stream].frames;
      dropped = regs.cleared[stream].match_dropped();
    end else dropped = 0;
    regs.stats_lock.put(1);
    if (resets != started) return;
    dropped += match_value[3] + match_value[4] + match_value[5];
    note_frames_done(stream, frames_done, taken);
    if (done != null) begin
      done.resolved = written_before + dropped;
      dones[stream].push_back(done);
    end
  endtask

  function void note_frames_done(int stream, int unsigned frames_done, longint unsigned taken);
    int enabled = 0;
    foreach (frame_order[stream][i]) begin
      bs_tb_match_frame frame = frame_order[stream][i];
      if (!frame.cfg.enable) continue;
      enabled++;
      if (enabled <= frames_done && !frame.done) begin
        frame.done = 1'b1;
        frame.done_seen = taken;
        frame.before_done = last_snapshot[stream];
      end
    end
    frames_seen[stream] = frames_done;
    last_snapshot[stream] = taken;
  endfunction

  // bs_match_pop: read the producer index, take the entries, write the consumer index.
  // The block has no final index of a match ring that moved, so the old ring is read up to
  // the entries the testbench saw acknowledged in it.
  task bs_match_pop(int stream);
    logic [31:0] prod;
    logic [31:0] value;
    int epoch;
    int index;
    int started = resets;
    bs_tb_stream_cfg cfg;
    regs.sread(stream, SREG_MATCH_PROD, prod);
    if (resets != started) return;
    index = int'(prod[15:0]);
    epoch = int'(prod[17:16]);
    if (!known[stream] || epoch != ring_epoch[stream]) begin
      if (known[stream] && consumed_ring[stream] != null)
        take_old(stream);
      regs.sread(stream, SREG_MATCH_CONS, value);
      if (resets != started) return;
      known[stream] = 1'b1;
      ring_epoch[stream] = epoch;
      consumer[stream] = int'(value[15:0]);
      consumed_ring[stream] = null;
    end
    cfg = epoch_cfg[stream][epoch];
    if (cfg == null) cfg = current_ring(stream);
    if (cfg == null || index == consumer[stream]) return;
    take(stream, cfg, consumer[stream], index);
    consumer[stream] = index;
    regs.swrite(stream, SREG_MATCH_CONS, {14'h0, 2'(epoch), 16'(index)});
  endtask

  // The match ring that entries go to now, or the newest one configured
  function bs_tb_stream_cfg current_ring(int stream);
    if (match_rings[stream].size() == 0) return null;
    if (match_ring[stream] != null) begin
      for (int i = match_rings[stream].size() - 1; i >= 0; i--) begin
        bs_tb_stream_cfg ring = match_rings[stream][i];
        if ($sformatf("%h/%0d", ring.match_base, ring.match_size) == match_ring[stream].key)
          return ring;
      end
    end
    return match_rings[stream][match_rings[stream].size()-1];
  endfunction

  function void take(int stream, bs_tb_stream_cfg cfg, int first, int last);
    int modulus = 2 * int'(cfg.match_size);
    int count = (last - first + modulus) % modulus;
    if (count > int'(cfg.match_size))
      bs_tb_log::error($sformatf("stream %0d match ring fill %0d above its size %0d (C %0d P %0d)",
                                 stream, count, cfg.match_size, first, last));
    if (consumed_ring[stream] == null) begin
      consumed_ring[stream] = new();
      consumed_ring[stream].key = $sformatf("%h/%0d", cfg.match_base, cfg.match_size);
    end
    for (int i = 0; i < count; i++) begin
      longint unsigned addr = 64'(cfg.match_base) +
          64'((((first + i) % modulus) % int'(cfg.match_size)) * MATCH_BYTES);
      bs_tb_match_entry entry;
      if (!slots.exists(addr) || !slots[addr].acked || slots[addr].popped) begin
        bs_tb_log::error($sformatf("stream %0d MATCH_PROD covers slot %h that holds no new entry",
                                   stream, addr));
        continue;
      end
      entry = slots[addr];
      for (int b = 0; b < MATCH_BYTES; b++) begin
        if (mem.read_byte(addr + 64'(b)) != entry.bytes[b]) begin
          bs_tb_log::error($sformatf("match slot %h byte %0d differs in memory", addr, b));
          break;
        end
      end
      entry.popped = 1'b1;
      received[stream].push_back(entry);
      consumed_ring[stream].acked++;
    end
  endfunction

  // Entries left in a ring that moved
  function void take_old(int stream);
    bs_tb_stream_cfg old = null;
    int left;
    foreach (match_rings[stream][i]) begin
      bs_tb_stream_cfg ring = match_rings[stream][i];
      if ($sformatf("%h/%0d", ring.match_base, ring.match_size) == consumed_ring[stream].key)
        old = ring;
    end
    if (old == null) return;
    left = 0;
    foreach (written[stream][i]) begin
      bs_tb_match_entry entry = written[stream][i];
      if (!entry.popped && entry.addr >= 64'(old.match_base) &&
          entry.addr < 64'(old.match_base) + 64'(old.match_size) * MATCH_BYTES)
        left++;
    end
    if (left > 0) take(stream, old, consumer[stream], consumer[stream] + left);
  endfunction

  // No more entries written, dropped or not stored than records committed
  function void check_counts(int stream, bs_tb_stats stats);
    int unsigned ended;
    if (!used[stream]) return;
    ended = stats.match_entries + stats.match_dropped() + stats.match_not_stored;
    if (ended > matching_commits[stream])
      bs_tb_log::error($sformatf(
                       "stream %0d: %0d match entries written, %0d dropped, %0d records not stored, only %0d records committed",
                       stream,
                       stats.match_entries,
                       stats.match_dropped(),
                       stats.match_not_stored,
                       matching_commits[stream]
                       ));
    if (stats.match_found > stats.match_entries)
      bs_tb_log::error($sformatf("stream %0d STAT_MATCH_FOUND %0d above STAT_MATCH_ENTRIES %0d",
                                 stream, stats.match_found, stats.match_entries));
  endfunction

  // Every committed record of matching settings has its entry written or dropped, or was
  // not stored
  function bit settled(int stream, bs_tb_stats stats);
    if (!used[stream]) return 1'b1;
    return stats.match_entries + stats.match_dropped() + stats.match_not_stored ==
        matching_commits[stream];
  endfunction

  function void report();
    for (int k = 0; k < build.num_streams; k++) begin
      if (!used[k]) continue;
      bs_tb_log::info($sformatf(
                      "MATCH stream %0d: %0d entries checked, %0d found, flags found %0d ratio %0d no-prev %0d prev-cut %0d capped %0d, %0d failed",
                      k,
                      checked[k],
                      found[k],
                      flagged[k][0],
                      flagged[k][1],
                      flagged[k][2],
                      flagged[k][3],
                      flagged[k][4],
                      failed_entries[k]
                      ));
    end
  endfunction
endclass
