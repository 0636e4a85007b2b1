// Firmware-like ring reader and interrupt handler

class bs_tb_ring_monitor;
  bs_tb_regs regs;
  bs_tb_scoreboard scoreboard;
  bs_tb_axi_mem mem;
  virtual bs_tb_sys_if sys;
  int num_streams;

  // Ring settings by ring epoch, learnt when an arm is taken. The ring epoch steps only when
  // an arm moves the ring or changes its size, and the block starts with no ring at epoch 0.
  bs_tb_stream_cfg epoch_cfg[4][4];
  longint unsigned placed_base[4];
  int unsigned placed_size[4];
  int placed_epoch[4];
  bit enabled[4];
  bit drain[4];
  bit known[4];
  int ring_epoch[4];
  int consumer[4];
  int interval = 300;
  bs_tb_record received[4][$];

  function new(bs_tb_regs regs, bs_tb_scoreboard scoreboard, bs_tb_axi_mem mem,
               virtual bs_tb_sys_if sys, int num_streams);
    this.regs = regs;
    this.scoreboard = scoreboard;
    this.mem = mem;
    this.sys = sys;
    this.num_streams = num_streams;
    foreach (drain[k]) drain[k] = 1'b1;
  endfunction

  int generation;

  function void reset();
    generation++;
    foreach (known[k]) known[k] = 1'b0;
    foreach (epoch_cfg[k, e]) epoch_cfg[k][e] = null;
    foreach (placed_epoch[k]) begin
      placed_base[k]  = 0;
      placed_size[k]  = 0;
      placed_epoch[k] = 0;
    end
  endfunction

  // Base and size as the shadow registers hold them
  function void arm_taken(int stream, bs_tb_stream_cfg armed);
    longint unsigned base = 64'(armed.ring_base) & ~64'hF;
    int unsigned size = armed.ring_size & 32'hFFFF;
    if (base != placed_base[stream] || size != placed_size[stream]) begin
      placed_base[stream]  = base;
      placed_size[stream]  = size;
      placed_epoch[stream] = (placed_epoch[stream] + 1) % 4;
    end
    epoch_cfg[stream][placed_epoch[stream]] = armed;
  endfunction

  task run();
    forever begin
      // Fifty cycles per step, to wake the thread rarely
      repeat ((interval + 49) / 50) #500;
      @(negedge sys.clk);
      if (sys.rst_n !== 1'b1) continue;
      for (int k = 0; k < num_streams; k++) begin
        if (enabled[k] && drain[k]) bs_ring_pop(k);
      end
    end
  endtask

  function int ring_slot(bs_tb_stream_cfg cfg, int index);
    return (index % (2 * cfg.ring_size)) % cfg.ring_size;
  endfunction

  task pop_range(int stream, bs_tb_stream_cfg cfg, int first, int last);
    int count = (last - first + 2 * cfg.ring_size) % (2 * int'(cfg.ring_size));
    if (count > cfg.ring_size)
      bs_tb_log::error($sformatf(
                       "stream %0d fill %0d above ring size %0d (C %0d P %0d)",
                       stream,
                       count,
                       cfg.ring_size,
                       first,
                       last
                       ));
    for (int i = 0; i < count; i++) begin
      bs_tb_record record;
      record = scoreboard.pop(stream, cfg.slot_addr(ring_slot(cfg, first + i)), mem);
      if (record != null) received[stream].push_back(record);
    end
  endtask

  // bs_ring_pop: read the producer index, take the records, write the consumer index
  task bs_ring_pop(int stream);
    logic [31:0] prod;
    logic [31:0] value;
    int epoch;
    int index;
    int started = generation;
    regs.sread(stream, SREG_RING_PROD, prod);
    if (generation != started) return;
    index = int'(prod[15:0]);
    epoch = int'(prod[17:16]);
    if (!known[stream] || epoch != ring_epoch[stream]) begin
      if (known[stream] && epoch_cfg[stream][ring_epoch[stream]] != null) begin
        bs_tb_stream_cfg old = epoch_cfg[stream][ring_epoch[stream]];
        regs.sread(stream, SREG_RING_FINAL, value);
        if (int'(value[17:16]) == ring_epoch[stream]) begin
          pop_range(stream, old, consumer[stream], int'(value[15:0]));
        end
        scoreboard.abandon(stream, old);
      end
      regs.sread(stream, SREG_RING_CONS, value);
      if (generation != started) return;
      known[stream] = 1'b1;
      ring_epoch[stream] = epoch;
      consumer[stream] = int'(value[15:0]);
    end
    if (epoch_cfg[stream][epoch] == null) return;
    if (index == consumer[stream]) return;
    pop_range(stream, epoch_cfg[stream][epoch], consumer[stream], index);
    consumer[stream] = index;
    regs.swrite(stream, SREG_RING_CONS, {14'h0, 2'(epoch), 16'(index)});
  endtask
endclass

typedef class bs_tb_env;

class bs_tb_irq_monitor;
  bs_tb_env env;
  bs_tb_regs regs;
  virtual bs_tb_sys_if sys;
  int num_streams;
  logic [2:0] enable[4];
  int frame_done_irqs[4];
  int thresh_irqs[4];
  int error_irqs[4];
  logic [4:0] errors_seen[4];
  bit check_on_frame_done = 1'b1;
  // Streams whose interrupts the test handles itself
  bit manual[4];

  function new(bs_tb_env env, bs_tb_regs regs, virtual bs_tb_sys_if sys, int num_streams);
    this.env = env;
    this.regs = regs;
    this.sys = sys;
    this.num_streams = num_streams;
  endfunction

  task set_enable(int stream, logic [2:0] bits);
    enable[stream] = bits;
    regs.swrite(stream, SREG_IRQ_ENABLE, 32'(bits));
  endtask

  task run();
    forever begin
      wait (sys.rst_n === 1'b1 && (sys.irq & 4'((1 << num_streams) - 1)) != 0);
      @(negedge sys.clk);
      for (int k = 0; k < num_streams; k++) begin
        if (sys.irq[k] === 1'b1 && sys.rst_n === 1'b1 && !manual[k]) handle(k);
      end
    end
  endtask

  task handle(int stream);
    logic [31:0] status;
    logic [31:0] errors;
    regs.sread(stream, SREG_IRQ_STATUS, status);
    if (sys.rst_n !== 1'b1) return;
    if ((status[2:0] & enable[stream]) == 0) begin
      // The bit may have been cleared since irq was sampled, by this handler's last write
      return;
    end
    if (status[IRQ_ERROR]) begin
      error_irqs[stream]++;
      regs.sread(stream, SREG_ERR_STATUS, errors);
      errors_seen[stream] |= errors[4:0];
      regs.swrite(stream, SREG_ERR_STATUS, errors);
      bs_tb_log::debug($sformatf(
                       "stream %0d error status %b at cycle %0d", stream, errors[4:0], sys.cycle));
    end
    if (status[IRQ_RING_THRESH]) begin
      thresh_irqs[stream]++;
      // A ring nobody drains keeps the level up, so its interrupt is masked
      if (env.ring_monitor.drain[stream] && env.ring_monitor.enabled[stream])
        env.ring_monitor.bs_ring_pop(stream);
      else set_enable(stream, enable[stream] & 3'b101);
    end
    regs.swrite(stream, SREG_IRQ_STATUS, {29'h0, status[2:0]});
    if (status[IRQ_FRAME_DONE]) begin
      frame_done_irqs[stream]++;
      if (check_on_frame_done) env.check_accounting(stream, 1'b0);
    end
  endtask
endclass
