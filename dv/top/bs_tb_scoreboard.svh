// Record scoreboard: placement in the rings, structure, duplicates, firmware pops

class bs_tb_record;
  int stream;
  longint unsigned addr;
  byte unsigned bytes[REC_BYTES];
  longint unsigned cycle;

  function int unsigned field(int offset, int size);
    int unsigned value = 0;
    for (int i = size - 1; i >= 0; i--) value = (value << 8) | bytes[offset+i];
    return value;
  endfunction

  function int x();
    return int'(field(0, 2));
  endfunction
  function int y();
    return int'(field(2, 2));
  endfunction
  function int scale();
    return int'(bytes[4] & 8'h03);
  endfunction
  function int flags();
    return int'(bytes[5]);
  endfunction
  function int angle();
    return int'(field(6, 2));
  endfunction
  function int unsigned response();
    return field(8, 4);
  endfunction
  function int frame_num();
    return int'(field(12, 2));
  endfunction
  function int sigma();
    return int'(field(14, 2));
  endfunction
  function int descriptor(int n);
    return int'(shortint'(field(16 + 2 * n, 2)));
  endfunction

  function string key();
    return $sformatf("%0d/%0d/%0d/%0d/%0d", stream, frame_num(), scale(), x(), y());
  endfunction

  function string hex();
    string text = "";
    foreach (bytes[i]) text = {text, $sformatf("%02x", bytes[i])};
    return text;
  endfunction

  function string sprint();
    return $sformatf(
        "stream %0d frame %0d scale %0d x %0.4f y %0.4f angle %0d sigma %0.3f resp %0d",
        stream,
        frame_num(),
        scale(),
        real'(x()) / 16.0,
        real'(y()) / 16.0,
        angle(),
        real'(sigma()) / 256.0,
        response()
    );
  endfunction
endclass

// A point the model predicts, in the testbench's own terms
class bs_tb_expect;
  int stream;
  int frame_num;
  int scale;
  int x;
  int y;
  bit capped;
  bit matched;
  byte unsigned rec[REC_BYTES];
  longint unsigned response;
  // Admission context of its frame, and the cycle its record was complete
  int grid_cell;
  int cell_cap;
  int max_pts;
  longint unsigned record_cycle;
  // Admission replayed from the probes: the candidate reached bs_adm, and what was decided
  bit arrived;
  int decision;
  longint unsigned decision_cycle;

  function string key();
    return $sformatf("%0d/%0d/%0d/%0d/%0d", stream, frame_num, scale, x, y);
  endfunction

  function string hex();
    string text = "";
    foreach (rec[i]) text = {text, $sformatf("%02x", rec[i])};
    return text;
  endfunction
endclass

// Slot of a ring as the scoreboard sees it
class bs_tb_slot;
  int stream;
  longint unsigned addr;
  byte unsigned bytes[REC_BYTES];
  bit written[REC_BYTES];
  int responses_due;
  bit failed;
  bit complete;
  bit acked;
  bs_tb_record record;

  function void start();
    foreach (written[i]) written[i] = 1'b0;
    responses_due = 0;
    failed = 1'b0;
    complete = 1'b0;
    acked = 1'b0;
    record = null;
  endfunction
endclass

class bs_tb_scoreboard;
  bs_tb_build_t build;
  bs_tb_stream_cfg rings[4][$];
  bs_tb_slot slots[longint unsigned];
  bs_tb_slot burst_slot[bs_tb_axi_burst];
  bit keys[string];
  bs_tb_record records[$];
  int completed[4];
  int acked[4];
  int popped[4];
  int failed_records[4];
  bs_tb_camera cameras[4];
  int dump_fd;
  int manifest_fd;
  bit structure_checks = 1'b1;
  // Output halted by an error response: records still written end as BUS_ERROR
  bit halted[4];
  bit tlm_checks;
  // Upright flag expected per stream, 2 when both values are legal after a change
  int upright_expected[4];
  int max_width[4];
  int max_height[4];
  int angle_histogram[8];
  int scale_histogram[4];

  // Expected records from the transaction-level model
  bs_tb_expect expected[string];
  // The same points per stream in the order bs_nms emits them
  bs_tb_expect emit_order[4][$];
  int expected_total[4];
  int expected_admitted[4];
  int matched[4];
  int unpredicted[4];
  // Records of points the model caps, judged once STAT_REJ_QUEUE of the stream is known
  string capped_records[4][$];
  int unsigned rej_queue_seen[4];
  bs_tb_adm_monitor admission;
  bs_tb_match_scoreboard match;

  function new(bs_tb_build_t build);
    this.build = build;
    foreach (upright_expected[k]) upright_expected[k] = build.orient_en ? 0 : 1;
  endfunction

  function void open_dump(string base);
    dump_fd = $fopen({base, "_records.txt"}, "w");
    manifest_fd = $fopen({base, "_manifest.txt"}, "w");
    if (dump_fd == 0 || manifest_fd == 0) bs_tb_log::fatal({"cannot write ", base, "_records.txt"});
  endfunction

  function void close_dump();
    if (dump_fd != 0) $fclose(dump_fd);
    if (manifest_fd != 0) $fclose(manifest_fd);
    dump_fd = 0;
    manifest_fd = 0;
  endfunction

  // A frame the camera sends, numbered from reset
  function void note_frame(int stream, int frame_num, bs_tb_frame frame);
    if (manifest_fd != 0 && frame.path != "")
      $fdisplay(manifest_fd, "%0d %0d %s", stream, frame_num, frame.path);
  endfunction

  function void add_ring(int stream, bs_tb_stream_cfg cfg);
    int up = (!build.orient_en || cfg.upright) ? 1 : 0;
    rings[stream].push_back(cfg.copy());
    if (rings[stream].size() == 1) upright_expected[stream] = up;
    else if (upright_expected[stream] != up) upright_expected[stream] = 2;
    if (cfg.width > max_width[stream]) max_width[stream] = cfg.width;
    if (cfg.height > max_height[stream]) max_height[stream] = cfg.height;
  endfunction

  // Block reset: frame numbers restart, and records not yet read are given up
  function void reset();
    foreach (capped_records[k]) begin
      judge_capped(k, rej_queue_seen[k]);
      rej_queue_seen[k] = 0;
    end
    keys.delete();
    foreach (slots[addr]) slots[addr].start();
    foreach (halted[k]) halted[k] = 1'b0;
    expected.delete();
    foreach (emit_order[k]) emit_order[k].delete();
    foreach (expected_total[k]) begin
      expected_total[k] = 0;
      expected_admitted[k] = 0;
      matched[k] = 0;
      unpredicted[k] = 0;
    end
  endfunction

  function bs_tb_stream_cfg ring_of(int stream, longint unsigned addr);
    for (int i = rings[stream].size() - 1; i >= 0; i--) begin
      if (rings[stream][i].in_ring(addr)) return rings[stream][i];
    end
    return null;
  endfunction

  function void on_burst(bs_tb_axi_burst burst);
    int stream = burst.id;
    longint unsigned last = burst.addr + 64'((burst.len + 1) * 16) - 1;
    bs_tb_stream_cfg ring;
    longint unsigned slot_addr;
    bs_tb_slot slot;
    if (match != null && match.claims(burst)) begin
      match.on_burst(burst);
      return;
    end
    if (stream >= build.num_streams) begin
      bs_tb_log::error($sformatf("AXI ID %0d is no stream", stream));
      return;
    end
    ring = ring_of(stream, burst.addr);
    if (ring == null) begin
      bs_tb_log::error($sformatf("stream %0d burst at %h outside its rings", stream, burst.addr));
      return;
    end
    if (burst.addr < 64'(ring.win_base) || last >= 64'(ring.win_limit))
      bs_tb_log::error($sformatf(
                       "stream %0d burst %h..%h outside window %h..%h",
                       stream,
                       burst.addr,
                       last,
                       ring.win_base,
                       ring.win_limit
                       ));
    slot_addr = burst.addr - ((burst.addr - 64'(ring.ring_base)) % REC_BYTES);
    if (last >= slot_addr + REC_BYTES)
      bs_tb_log::error($sformatf("stream %0d burst %h..%h crosses a slot", stream, burst.addr, last
                       ));
    if (!slots.exists(slot_addr)) begin
      slots[slot_addr] = new();
      slots[slot_addr].stream = stream;
      slots[slot_addr].addr = slot_addr;
      slots[slot_addr].start();
    end
    slot = slots[slot_addr];
    if (burst.addr == slot_addr) begin
      if (slot.complete && !slot.failed)
        bs_tb_log::error(
            $sformatf("stream %0d slot %h overwritten before software read it", stream, slot_addr));
      slot.start();
    end
    slot.responses_due++;
    burst_slot[burst] = slot;
    if (burst.resp != 2'b00) begin
      slot.failed = 1'b1;
      halted[stream] = 1'b1;
      return;
    end
    if (halted[stream]) slot.failed = 1'b1;
    foreach (burst.data[i]) begin
      for (int b = 0; b < 16; b++) begin
        int offset = int'(burst.addr - slot_addr) + 16 * i + b;
        if (offset < REC_BYTES) begin
          slot.bytes[offset]   = burst.data[i][8*b+:8];
          slot.written[offset] = 1'b1;
        end
      end
    end
    foreach (slot.written[i]) if (!slot.written[i]) return;
    slot.complete = 1'b1;
    completed[stream]++;
    slot.record = new();
    slot.record.stream = stream;
    slot.record.addr = slot_addr;
    slot.record.bytes = slot.bytes;
    slot.record.cycle = burst.w_cycle;
    check_record(slot.record, ring);
  endfunction

  function void on_response(bs_tb_axi_burst burst);
    bs_tb_slot slot;
    if (match != null) match.on_response(burst);
    if (!burst_slot.exists(burst)) return;
    slot = burst_slot[burst];
    burst_slot.delete(burst);
    if (burst.resp != 2'b00) slot.failed = 1'b1;
    slot.responses_due--;
    if (slot.responses_due == 0 && slot.complete && !slot.acked) begin
      if (slot.failed) failed_records[slot.stream]++;
      else begin
        slot.acked = 1'b1;
        acked[slot.stream]++;
        if (match != null) match.on_commit(slot.record, ring_of(slot.stream, slot.addr));
      end
    end
  endfunction

  function void check_record(bs_tb_record record, bs_tb_stream_cfg ring);
    int upright;
    longint norm = 0;
    string where = record.sprint();
    if (dump_fd != 0) $fdisplay(dump_fd, "%0d %s", record.stream, record.hex());
    records.push_back(record);
    scale_histogram[record.scale()]++;
    angle_histogram[record.angle()>>13]++;
    bs_tb_log::debug({"record ", where});
    if (keys.exists(record.key())) bs_tb_log::error({"duplicate record ", where});
    keys[record.key()] = 1'b1;
    if (tlm_checks) compare_model(record);
    if (!structure_checks) return;

    if ((record.bytes[4] & 8'hFC) != 0) bs_tb_log::error({"scale code upper bits set: ", where});
    if (!build.octave2_en && record.scale() > 1)
      bs_tb_log::error({"second octave scale without OCTAVE2_EN: ", where});
    if ((record.flags() & 8'hFC) != 0) bs_tb_log::error({"flag upper bits set: ", where});
    upright = (record.flags() >> 1) & 1;
    if (upright_expected[record.stream] != 2 && upright != upright_expected[record.stream])
      bs_tb_log::error({"upright flag not as configured: ", where});
    if (upright == 1 && record.angle() != 0)
      bs_tb_log::error({"upright record with an angle: ", where});
    if (record.x() >= max_width[record.stream] * 16 || record.y() >= max_height[record.stream] * 16)
      bs_tb_log::error({"record outside the frame: ", where});
    if (record.frame_num() >= cameras[record.stream].frames_started + 1)
      bs_tb_log::error($sformatf(
                       "record of frame %0d, only %0d frames started: %s",
                       record.frame_num(),
                       cameras[record.stream].frames_started,
                       where
                       ));
    // Refined scale stays within half a scale step of the detection scale
    begin
      int centre[4] = '{512, 717, 922, 1331};
      int step[4] = '{205, 205, 410, 410};
      int offset = record.sigma() - centre[record.scale()];
      if (offset < -(step[record.scale()] / 2 + 1) || offset > step[record.scale()] / 2 + 1)
        bs_tb_log::error($sformatf(
                         "refined scale %0d more than half a step from %0d: %s",
                         record.sigma(),
                         centre[record.scale()],
                         where
                         ));
    end

    // Unit length maps to 32767, and sum |d| is never below |sum d|
    for (int n = 0; n < 64; n++) norm += longint'(record.descriptor(n)) * record.descriptor(n);
    if (norm != 0) begin
      real length = $sqrt(real'(norm));
      if (length < 32767.0 - 24.0 || length > 32767.0 + 24.0)
        bs_tb_log::error($sformatf("descriptor length %0.1f, expected 32767: %s", length, where));
    end
    for (int n = 0; n < 64; n += 4) begin
      int sum_x = record.descriptor(n);
      int sum_y = record.descriptor(n + 1);
      int abs_x = record.descriptor(n + 2);
      int abs_y = record.descriptor(n + 3);
      if (abs_x < 0 || abs_y < 0 || abs_x + 1 < (sum_x < 0 ? -sum_x : sum_x) ||
          abs_y + 1 < (sum_y < 0 ? -sum_y : sum_y)) begin
        bs_tb_log::error($sformatf(
                         "subregion %0d sums inconsistent (%0d %0d %0d %0d): %s",
                         n / 4,
                         sum_x,
                         sum_y,
                         abs_x,
                         abs_y,
                         where
                         ));
        break;
      end
    end
  endfunction

  function void compare_model(bs_tb_record record);
    bs_tb_expect point;
    string where = record.sprint();
    if (!expected.exists(record.key())) begin
      unpredicted[record.stream]++;
      bs_tb_log::error({"record the model does not predict: ", where});
      return;
    end
    point = expected[record.key()];
    if (point.decision != ADM_NONE) begin
      // Admission replayed exactly: only an admitted point may have a record
      if (point.decision != ADM_ADMITTED)
        bs_tb_log::error($sformatf(
                         "record of a point that admission rejected (%s) in cycle %0d: %s",
                         decision_name(point.decision),
                         point.decision_cycle,
                         where
                         ));
      else if (!point.matched) matched[record.stream]++;
    end else if (point.capped) capped_records[record.stream].push_back(where);
    else if (!point.matched) matched[record.stream]++;
    point.matched = 1'b1;
    point.record_cycle = record.cycle;
    for (int i = 0; i < REC_BYTES; i++) begin
      if (record.bytes[i] != point.rec[i]) begin
        bs_tb_log::error(
            $sformatf(
            "record byte %0d is %02x, model %02x: %s", i, record.bytes[i], point.rec[i], where));
        bs_tb_log::info({"  seen  ", record.hex()});
        bs_tb_log::info({"  model ", point.hex()});
        break;
      end
    end
  endfunction

  function void add_expected(bs_tb_expect point);
    expected[point.key()] = point;
    emit_order[point.stream].push_back(point);
    expected_total[point.stream]++;
    if (!point.capped) expected_admitted[point.stream]++;
  endfunction

  // The model has no scale queue, so a queue-full rejection frees cap room that a later
  // candidate takes. Each rejection frees at most one place, so a stream never has more
  // records of capped points than queue-full rejections.
  function void judge_capped(int stream, int unsigned rej_queue);
    if (capped_records[stream].size() == 0) return;
    if (capped_records[stream].size() > rej_queue) begin
      bs_tb_log::error($sformatf(
                       "stream %0d: %0d records of points the model caps, only %0d queue-full rejections",
                       stream,
                       capped_records[stream].size(),
                       rej_queue
                       ));
      foreach (capped_records[stream][i])
      bs_tb_log::error({"record of a point the model rejects by a cap: ", capped_records[stream][i]
                       });
    end else begin
      bs_tb_log::info($sformatf(
                      "stream %0d: %0d records of points the model caps, allowed by %0d queue-full rejections",
                      stream,
                      capped_records[stream].size(),
                      rej_queue
                      ));
    end
    capped_records[stream].delete();
  endfunction

  // Admission replayed candidate by candidate on a stream that dropped nothing, so that every
  // admitted point has a record. A candidate without a record that passes both caps at its
  // turn was rejected by a full queue. Its decision comes after the line that completes its
  // detector row started, so the points of its scale whose records were complete by then had
  // left the queue, and QUEUE_DEPTH others must still have been in it. first_line holds the
  // start cycle of line 0 of every frame number, and period the line period.
  function void replay_admission(int stream, bs_tb_stats stats, int queue_depth,
                                 longint unsigned first_line[int], int period, int height);
    int cell_count[256];
    int frame_admitted = 0;
    int frame = -1;
    int admitted = 0;
    int rej_cell = 0;
    int rej_frame = 0;
    int rej_queue = 0;
    bs_tb_expect earlier[4][$];
    if (stats.dropped() != 0) begin
      bs_tb_log::error($sformatf(
                       "stream %0d dropped %0d points, so admission cannot be replayed",
                       stream,
                       stats.dropped()
                       ));
      return;
    end
    foreach (emit_order[stream][i]) begin
      bs_tb_expect point = emit_order[stream][i];
      if (point.frame_num != frame) begin
        frame = point.frame_num;
        frame_admitted = 0;
        foreach (cell_count[c]) cell_count[c] = 0;
      end
      if (point.matched) begin
        if (cell_count[point.grid_cell] >= point.cell_cap || frame_admitted >= point.max_pts)
          bs_tb_log::error($sformatf(
                           "record of a point that its cell (%0d of %0d) or frame (%0d of %0d) rejects at its turn: stream %0d frame %0d scale %0d x %0d y %0d",
                           cell_count[point.grid_cell],
                           point.cell_cap,
                           frame_admitted,
                           point.max_pts,
                           stream,
                           point.frame_num,
                           point.scale,
                           point.x,
                           point.y
                           ));
        cell_count[point.grid_cell]++;
        frame_admitted++;
        admitted++;
        earlier[point.scale].push_back(point);
      end else if (cell_count[point.grid_cell] >= point.cell_cap) begin
        rej_cell++;
      end else if (frame_admitted >= point.max_pts) begin
        rej_frame++;
      end else begin
        int line = (point.y >> 4) + 24;
        longint unsigned decided;
        int in_queue = 0;
        rej_queue++;
        if (line > height - 1) line = height - 1;
        if (!first_line.exists(point.frame_num)) begin
          bs_tb_log::error($sformatf("no line timing of frame %0d", point.frame_num));
          continue;
        end
        decided = first_line[point.frame_num] + 64'(line) * 64'(period);
        foreach (earlier[point.scale][j]) begin
          if (earlier[point.scale][j].record_cycle >= decided) in_queue++;
        end
        if (in_queue < queue_depth)
          bs_tb_log::error($sformatf(
                           "queue-full rejection with at most %0d points of its scale queued: stream %0d frame %0d scale %0d x %0d y %0d",
                           in_queue,
                           stream,
                           point.frame_num,
                           point.scale,
                           point.x,
                           point.y
                           ));
      end
    end
    bs_tb_log::info($sformatf(
                    "stream %0d admission replayed: %0d admitted, rejected %0d by cell, %0d by frame, %0d by a full queue",
                    stream,
                    admitted,
                    rej_cell,
                    rej_frame,
                    rej_queue
                    ));
    if (stats.admitted != admitted || stats.rej_cell != rej_cell || stats.rej_frame != rej_frame ||
        stats.rej_queue != rej_queue)
      bs_tb_log::error($sformatf("stream %0d statistics differ from the replay: %s", stream,
                                 stats.sprint()));
  endfunction

  function bit capped_pending();
    foreach (capped_records[k]) if (capped_records[k].size() != 0) return 1'b1;
    return 1'b0;
  endfunction

  function string decision_name(int decision);
    case (decision)
      ADM_ADMITTED: return "admitted";
      ADM_CELL: return "cell cap";
      ADM_FRAME: return "frame cap";
      ADM_QUEUE: return "queue full";
      default: return "none";
    endcase
  endfunction

  // Points the admission replay admitted that no record matched
  function int replay_unmatched(int stream);
    int count = 0;
    foreach (expected[key]) begin
      if (expected[key].stream == stream && expected[key].decision == ADM_ADMITTED &&
          !expected[key].matched)
        count++;
    end
    return count;
  endfunction

  // Admitted points of the model that no record matched
  function int unmatched(int stream);
    int count = 0;
    foreach (expected[key]) begin
      if (expected[key].stream == stream && !expected[key].capped && !expected[key].matched)
        count++;
    end
    return count;
  endfunction

  // Firmware read of one ring slot; returns the record
  function bs_tb_record pop(int stream, longint unsigned addr, bs_tb_axi_mem mem);
    bs_tb_slot   slot;
    bs_tb_record record;
    if (!slots.exists(addr) || !slots[addr].complete || slots[addr].failed) begin
      bs_tb_log::error(
          $sformatf("stream %0d producer index covers slot %h that holds no record", stream, addr));
      return null;
    end
    slot = slots[addr];
    if (slot.stream != stream)
      bs_tb_log::error($sformatf("slot %h of stream %0d popped by %0d", addr, slot.stream, stream));
    if (!slot.acked)
      bs_tb_log::error($sformatf("stream %0d slot %h counted before its responses", stream, addr));
    for (int i = 0; i < REC_BYTES; i++) begin
      if (mem.read_byte(addr + 64'(i)) != slot.bytes[i]) begin
        bs_tb_log::error($sformatf("slot %h byte %0d differs in memory", addr, i));
        break;
      end
    end
    record = slot.record;
    slot.start();
    popped[stream]++;
    return record;
  endfunction

  // Records of a ring left behind when the ring moved
  function void abandon(int stream, bs_tb_stream_cfg ring);
    foreach (slots[addr]) begin
      if (slots[addr].stream == stream && ring.in_ring(addr)) slots[addr].start();
    end
  endfunction

  function void report();
    bs_tb_log::info($sformatf(
                    "scoreboard: records %0d %0d %0d %0d, acknowledged %0d %0d %0d %0d, popped %0d %0d %0d %0d",
                    completed[0],
                    completed[1],
                    completed[2],
                    completed[3],
                    acked[0],
                    acked[1],
                    acked[2],
                    acked[3],
                    popped[0],
                    popped[1],
                    popped[2],
                    popped[3]
                    ));
    bs_tb_log::info($sformatf(
                    "scales %0d %0d %0d %0d, angle octants %0d %0d %0d %0d %0d %0d %0d %0d",
                    scale_histogram[0],
                    scale_histogram[1],
                    scale_histogram[2],
                    scale_histogram[3],
                    angle_histogram[0],
                    angle_histogram[1],
                    angle_histogram[2],
                    angle_histogram[3],
                    angle_histogram[4],
                    angle_histogram[5],
                    angle_histogram[6],
                    angle_histogram[7]
                    ));
  endfunction
endclass
