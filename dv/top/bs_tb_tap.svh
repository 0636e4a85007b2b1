// Records that wait in the writer for a pending place of the matcher

class bs_tb_tap_watch;
  bs_tb_axi_mem mem;
  bit seen;
  // Stream of the complete record in each engine's slot, -1 when none
  int complete[4][4];
  bit room[4];
  // Records of each stream issued, written up to their last W beat, and complete records
  // whose slot came back. A record given back without its last beat was dropped.
  int issued[4];
  int written[4];
  int released[4];
  // The wait for room in progress, 0 when none, and the longest since clear_waits. Waits
  // inside a stall window of the memory are not counted.
  longint unsigned wait_from[4];
  longint unsigned longest[4];
  longint unsigned longest_from[4];
  int waits[4];
  int most_waiting[4];

  function new(bs_tb_axi_mem mem);
    this.mem = mem;
    reset();
    clear_waits();
  endfunction

  function void reset();
    foreach (complete[e, s]) complete[e][s] = -1;
    foreach (room[k]) begin
      room[k] = 1'b1;
      issued[k] = 0;
      written[k] = 0;
      released[k] = 0;
      wait_from[k] = 0;
    end
  endfunction

  function void clear_waits();
    foreach (longest[k]) begin
      wait_from[k] = 0;
      longest[k] = 0;
      longest_from[k] = 0;
      waits[k] = 0;
      most_waiting[k] = 0;
    end
  endfunction

  function void on_complete(int engine, int slot, int stream);
    seen = 1'b1;
    if (complete[engine][slot] >= 0)
      bs_tb_log::error($sformatf("engine %0d slot %0d: a record completed over a complete one",
                                 engine, slot));
    complete[engine][slot] = stream;
  endfunction

  function void on_release(int engine, int slot);
    if (complete[engine][slot] < 0) return;
    released[complete[engine][slot]]++;
    complete[engine][slot] = -1;
  endfunction

  function void on_tap(logic [3:0] issue, logic [3:0] room_now, bit last_beat, int beat_stream);
    foreach (room[k]) begin
      room[k] = room_now[k] === 1'b1;
      if (issue[k] === 1'b1) issued[k]++;
    end
    if (last_beat) written[beat_stream]++;
  endfunction

  // Complete records of a stream that have not been issued, or have been picked and not
  // yet issued
  function int unissued(int stream);
    int count = 0;
    foreach (complete[e, s]) if (complete[e][s] == stream) count++;
    return count - (issued[stream] - written[stream]);
  endfunction

  function bit waiting(int stream);
    return !room[stream] && unissued(stream) > 0;
  endfunction

  function void step(longint unsigned cycle);
    foreach (room[k]) begin
      if (waiting(k) && !mem.stalled()) begin
        if (wait_from[k] == 0) begin
          wait_from[k] = cycle;
          waits[k]++;
        end
        if (cycle - wait_from[k] + 1 > longest[k]) begin
          longest[k] = cycle - wait_from[k] + 1;
          longest_from[k] = wait_from[k];
        end
        if (unissued(k) > most_waiting[k]) most_waiting[k] = unissued(k);
      end else wait_from[k] = 0;
    end
  endfunction

  function string sprint(int stream);
    return $sformatf(
        "%0d waits for room outside write stalls, longest %0d cycles from cycle %0d, at most %0d records waiting",
        waits[stream],
        longest[stream],
        longest_from[stream],
        most_waiting[stream]
    );
  endfunction
endclass
