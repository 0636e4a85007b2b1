// Camera model: one AXI4-Stream pixel source that never waits

class bs_tb_camera_job;
  bs_tb_frame frame;
  int line_period;
  int gap_before = 200;
  int beat_gap_pct = 0;

  // Injected ingress faults, -1 for none
  int short_line_row = -1;
  int long_line_row = -1;
  int early_tuser_row = -1;
  int early_line_row = -1;
  // Lone tuser beats right before the first pixel, each discarded by the next
  int lone_tusers = 0;
  // Last row sent, -1 for all. The frame then ends with the next job's tuser or stays cut
  // by a short line on that row.
  int last_row = -1;
  // Row whose last beat has no tlast, and the beats a long line adds
  int no_tlast_row = -1;
  int long_line_extra = 8;

  // Filled in by the camera
  longint unsigned sof_cycle;
  longint unsigned first_line_cycle;
  longint unsigned eof_cycle;
  int frame_index = -1;
  bit lost_beats;
  bit done;

  function new(bs_tb_frame frame, int line_period);
    this.frame = frame;
    this.line_period = line_period;
  endfunction

  function bit faulty();
    return short_line_row >= 0 || long_line_row >= 0 || early_tuser_row >= 0 || last_row >= 0 ||
        no_tlast_row >= 0 || lost_beats;
  endfunction
endclass

class bs_tb_camera;
  int stream;
  virtual bs_tb_axis_if vif;
  virtual bs_tb_sys_if sys;
  mailbox #(bs_tb_camera_job) jobs;
  bs_tb_camera_job history[$];
  bs_tb_camera_job current;
  int frames_started;
  int pending;
  // Frames sent to a disabled stream, which the block discards without a frame number
  int disabled_frames;
  bit busy;
  bit sof_sent;
  longint unsigned last_line_start;
  bit tready_checks = 1'b1;

  function new(int stream, virtual bs_tb_axis_if vif, virtual bs_tb_sys_if sys);
    this.stream = stream;
    this.vif = vif;
    this.sys = sys;
    jobs = new();
  endfunction

  function void idle();
    vif.tvalid = 1'b0;
    vif.tdata  = '0;
    vif.tuser  = 1'b0;
    vif.tlast  = 1'b0;
  endfunction

  // Frame numbering restarts with the block reset
  function void reset_count();
    frames_started  = 0;
    disabled_frames = 0;
    last_line_start = 0;
  endfunction

  // A new arm written now is taken by the next frame sent, not by one already queued
  task wait_arm_point();
    while (jobs.num() > 0 || (busy && !sof_sent)) @(negedge vif.clk);
  endtask

  task send(bs_tb_camera_job job);
    pending++;
    jobs.put(job);
  endtask

  task wait_idle();
    while (pending > 0) @(negedge vif.clk);
  endtask

  task run();
    idle();
    forever begin
      bs_tb_camera_job job;
      jobs.get(job);
      busy = 1'b1;
      sof_sent = 1'b0;
      current = job;
      drive_frame(job);
      history.push_back(job);
      job.done = 1'b1;
      busy = 1'b0;
      pending--;
    end
  endtask

  // One beat at the next negedge; the handshake is judged just before the posedge
  task beat(bs_tb_camera_job job, byte unsigned data, bit user, bit last, bit counted = 1'b1);
    @(negedge vif.clk);
    vif.tvalid = 1'b1;
    vif.tdata  = data;
    vif.tuser  = user;
    vif.tlast  = last;
    #4;
    if (sys.rst_n !== 1'b1) begin
      job.lost_beats = 1'b1;
      if (vif.tready !== 1'b0)
        bs_tb_log::error($sformatf("stream %0d tready high in reset", stream));
    end else if (vif.tready !== 1'b1 && tready_checks) begin
      bs_tb_log::error($sformatf("stream %0d tready low out of reset", stream));
    end
    if (user && counted && sys.rst_n === 1'b1) frames_started++;
  endtask

  task idle_cycle();
    @(negedge vif.clk);
    idle();
  endtask

  task drive_frame(bs_tb_camera_job job);
    longint unsigned line_start;
    int rows[$];
    bit restart[$];
    repeat (job.gap_before) idle_cycle();

    // Line plan, with the restart of an early start of frame
    for (int r = 0; r < job.frame.height; r++) begin
      if (r == job.early_tuser_row) begin
        for (int q = 0; q < job.frame.height; q++) begin
          rows.push_back(q);
          restart.push_back(q == 0);
        end
        break;
      end
      rows.push_back(r);
      restart.push_back(r == 0);
    end

    // The first line keeps the line period to the last line of the previous frame
    job.frame_index = frames_started;
    job.sof_cycle = sys.cycle;
    line_start = sys.cycle + 1;
    if (last_line_start != 0 && line_start < last_line_start + 64'(job.line_period))
      line_start = last_line_start + 64'(job.line_period);
    foreach (rows[i]) begin
      int row = rows[i];
      int length = job.frame.width;
      int slack;
      if (job.last_row >= 0 && i > job.last_row) break;
      if (i == job.short_line_row) length = job.frame.width / 2;
      if (i == job.long_line_row) length = job.frame.width + job.long_line_extra;
      if (i == 0) begin
        if (line_start < sys.cycle + 1 + 64'(job.lone_tusers))
          line_start = sys.cycle + 1 + 64'(job.lone_tusers);
        while (sys.cycle + 1 + 64'(job.lone_tusers) < line_start) idle_cycle();
        repeat (job.lone_tusers) beat(job, 8'h00, 1'b1, 1'b0, 1'b0);
      end
      while (sys.cycle + 1 < line_start) idle_cycle();
      last_line_start = sys.cycle + 1;
      if (i == 0) begin
        job.first_line_cycle = last_line_start;
        if (job.lone_tusers > 0)
          bs_tb_log::debug($sformatf(
                           "stream %0d: %0d lone tuser beats, first line at cycle %0d",
                           stream,
                           job.lone_tusers,
                           last_line_start
                           ));
      end
      sof_sent = 1'b1;
      slack = job.line_period - length - 2;
      for (int x = 0; x < length; x++) begin
        byte unsigned data = (x < job.frame.width) ? job.frame.at(x, row) : 8'h55;
        while (job.beat_gap_pct > 0 && slack > 0 && $urandom_range(
            99
        ) < job.beat_gap_pct) begin
          idle_cycle();
          slack--;
        end
        beat(job, data, restart[i] && x == 0, x == length - 1 && i != job.no_tlast_row);
      end
      idle_cycle();
      if (i + 1 == job.early_line_row) line_start += job.line_period / 2;
      else line_start += job.line_period;
    end
    job.eof_cycle = sys.cycle;
  endtask
endclass
