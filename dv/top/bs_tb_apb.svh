// APB4 driver and the register helpers firmware would call

class bs_tb_apb;
  virtual bs_tb_apb_if vif;
  virtual bs_tb_sys_if sys;
  semaphore lock;
  int timeout = 1000;
  int transfers;
  // sys.cycle just before the rising edge that ends the last access phase
  longint unsigned access_cycle;

  function new(virtual bs_tb_apb_if vif, virtual bs_tb_sys_if sys);
    this.vif = vif;
    this.sys = sys;
    lock = new(1);
    idle();
  endfunction

  function void idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // Setup phase at the next negedge, or at this one when the caller already stands on it
  task transfer(bit write, int addr, logic [31:0] wdata, logic [3:0] strobe,
                output logic [31:0] rdata, output bit slverr, input bit aligned = 1'b0);
    lock.get(1);
    drive(write, addr, wdata, strobe, rdata, slverr, aligned);
    lock.put(1);
  endtask

  // Back-to-back transfers for a caller that holds the lock. A transfer returns at the
  // negedge after its access phase, so gap 0 puts the next setup phase in the cycle right
  // after that access phase.
  task transfer_held(bit write, int addr, logic [31:0] wdata, int gap,
                     output logic [31:0] rdata, output bit slverr);
    repeat (gap) @(negedge vif.clk);
    drive(write, addr, wdata, 4'hF, rdata, slverr, 1'b1);
  endtask

  task drive(bit write, int addr, logic [31:0] wdata, logic [3:0] strobe,
             output logic [31:0] rdata, output bit slverr, input bit aligned);
    int waited = 0;
    if (!aligned) @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = 12'(addr);
    vif.pwdata = write ? wdata : 32'h0;
    vif.pstrb = write ? strobe : 4'h0;
    vif.pprot = 3'b000;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    forever begin
      #4;
      if (vif.pready === 1'b1 && sys.rst_n === 1'b1) break;
      waited++;
      if (waited > timeout) bs_tb_log::fatal($sformatf("APB no pready at %h", addr));
      @(negedge vif.clk);
    end
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    if ($isunknown(slverr) || (!write && $isunknown(rdata)))
      bs_tb_log::error($sformatf("APB unknown response at %h", addr));
    access_cycle = sys.cycle;
    @(negedge vif.clk);
    idle();
    transfers++;
  endtask
endclass

class bs_tb_regs;
  bs_tb_apb apb;
  // Counts read just before each STAT_CLEAR, which firmware adds to every later read
  bs_tb_stats cleared[4];
  semaphore stats_lock;
  // Set once a test uses matching: configurations then write the match registers, and
  // statistics snapshots include the match counters
  bit match_regs;
  // Match ring base and size as the shadow registers hold them
  longint unsigned match_base[4];
  int unsigned match_size[4];

  function new(bs_tb_apb apb);
    this.apb = apb;
    stats_lock = new(1);
  endfunction

  function void reset_totals();
    foreach (cleared[k]) cleared[k] = null;
  endfunction

  function void reset_shadow();
    foreach (match_base[k]) begin
      match_base[k] = 0;
      match_size[k] = 0;
    end
  endfunction

  task read(int addr, output logic [31:0] data);
    bit slverr;
    apb.transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
    if (slverr) bs_tb_log::error($sformatf("APB read of %h answered pslverr", addr));
  endtask

  task write(int addr, logic [31:0] data, logic [3:0] strobe = 4'hF);
    bit slverr;
    logic [31:0] unused;
    apb.transfer(1'b1, addr, data, strobe, unused, slverr);
    if (slverr) bs_tb_log::error($sformatf("APB write of %h answered pslverr", addr));
  endtask

  task read_raw(int addr, output logic [31:0] data, output bit slverr);
    apb.transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
  endtask

  task write_raw(int addr, logic [31:0] data, logic [3:0] strobe, output bit slverr);
    logic [31:0] unused;
    apb.transfer(1'b1, addr, data, strobe, unused, slverr);
  endtask

  task sread(int stream, int offset, output logic [31:0] data);
    read(stream_reg(stream, offset), data);
  endtask

  task swrite(int stream, int offset, logic [31:0] data);
    write(stream_reg(stream, offset), data);
  endtask

  // bs_stream_config: every shadow register of the stream
  task bs_stream_config(int stream, bs_tb_stream_cfg cfg);
    swrite(stream, SREG_SIZE, {4'h0, 12'(cfg.height), 4'h0, 12'(cfg.width)});
    swrite(stream, SREG_LINE_PERIOD, 32'(cfg.line_period));
    swrite(stream, SREG_WEIGHT, 32'(cfg.weight));
    swrite(stream, SREG_PTS, {16'(cfg.max_pts), 16'(cfg.min_pts)});
    swrite(stream, SREG_GRID, {19'h0, 5'(cfg.grid_y), 3'h0, 5'(cfg.grid_x)});
    swrite(stream, SREG_TH_INIT, cfg.th_init);
    swrite(stream, SREG_TH_MIN, cfg.th_min);
    swrite(stream, SREG_TH_MAX, cfg.th_max);
    swrite(stream, SREG_TH_GAIN, 32'(cfg.th_gain));
    swrite(stream, SREG_RING_BASE_LO, cfg.ring_base[31:0]);
    swrite(stream, SREG_RING_BASE_HI, 32'(cfg.ring_base[39:32]));
    swrite(stream, SREG_RING_SIZE, 32'(cfg.ring_size));
    swrite(stream, SREG_RING_THRESH, 32'(cfg.ring_thresh));
    swrite(stream, SREG_WIN_BASE_LO, cfg.win_base[31:0]);
    swrite(stream, SREG_WIN_BASE_HI, 32'(cfg.win_base[39:32]));
    swrite(stream, SREG_WIN_LIMIT_LO, cfg.win_limit[31:0]);
    swrite(stream, SREG_WIN_LIMIT_HI, 32'(cfg.win_limit[39:32]));
    if (match_regs) bs_match_config(stream, cfg);
    swrite(stream, SREG_CFG, {30'h0, cfg.upright, cfg.enable});
  endtask

  // Match settings and match ring, shadow registers like the others
  task bs_match_config(int stream, bs_tb_stream_cfg cfg);
    swrite(stream, SREG_MATCH_CFG, {
           8'(cfg.match_ratio),
           8'(cfg.match_visit),
           8'(cfg.match_radius),
           1'b0,
           3'(cfg.match_shift),
           2'b00,
           cfg.match_sign,
           cfg.match_en
           });
    swrite(stream, SREG_MATCH_BASE_LO, cfg.match_base[31:0]);
    swrite(stream, SREG_MATCH_BASE_HI, 32'(cfg.match_base[39:32]));
    swrite(stream, SREG_MATCH_SIZE, 32'(cfg.match_size));
    match_base[stream] = 64'(cfg.match_base) & ~64'hF;
    match_size[stream] = cfg.match_size & 32'hFFFF;
  endtask

  // bs_stream_arm: shadow registers latch at the next start of frame
  task bs_stream_arm(int stream);
    swrite(stream, SREG_ARM, 32'h1);
  endtask

  // bs_stream_stats: the first read takes the snapshot
  task bs_stream_stats(int stream, output bs_tb_stats stats);
    stats_lock.get(1);
    read_stats(stream, stats);
    if (cleared[stream] != null) stats.add(cleared[stream]);
    stats_lock.put(1);
  endtask

  // bs_stream_stats_clear: keep the running totals, then clear the counters
  task bs_stream_stats_clear(int stream);
    bs_tb_stats stats;
    stats_lock.get(1);
    read_stats(stream, stats);
    if (cleared[stream] != null) stats.add(cleared[stream]);
    cleared[stream] = stats;
    swrite(stream, SREG_STAT_CLEAR, 32'h1);
    stats_lock.put(1);
  endtask

  task read_stats(int stream, output bs_tb_stats stats);
    logic [31:0] value[17];
    stats = new();
    for (int i = 0; i < 17; i++) sread(stream, SREG_STAT_CANDIDATES + 4 * i, value[i]);
    stats.candidates = value[0];
    stats.admitted = value[1];
    stats.rej_cell = value[2];
    stats.rej_frame = value[3];
    stats.rej_queue = value[4];
    stats.emitted = value[5];
    for (int i = 0; i < NUM_DROPS; i++) stats.drop[i] = value[6+i];
    stats.ring_full = value[12];
    stats.ingress_err = value[13];
    stats.timing_err = value[14];
    stats.overrun_err = value[15];
    stats.frames = value[16];
    if (match_regs) begin
      logic [31:0] match_value[NUM_MATCH_STATS];
      for (int i = 0; i < NUM_MATCH_STATS; i++)
        sread(stream, SREG_STAT_MATCH_FIRST + 4 * i, match_value[i]);
      stats.match_entries = match_value[0];
      stats.match_found = match_value[1];
      stats.match_not_stored = match_value[2];
      stats.match_drop_full = match_value[3];
      stats.match_drop_window = match_value[4];
      stats.match_drop_bus = match_value[5];
    end
  endtask

  task set_halt(bit halt);
    write(REG_CTRL, {31'h0, halt});
  endtask

  task read_idle(output bit idle);
    logic [31:0] value;
    read(REG_STATUS, value);
    idle = value[0];
  endtask
endclass
