// AXI4 write memory with random backpressure, response latency and injected errors

typedef class bs_tb_scoreboard;

class bs_tb_axi_burst;
  int id;
  longint unsigned addr;
  int len;
  logic [127:0] data[$];
  logic [1:0] resp;
  longint unsigned aw_cycle;
  longint unsigned w_cycle;
  longint unsigned b_ready_cycle;
  longint unsigned b_cycle;
endclass

class bs_tb_axi_mem;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int MAX_OUTSTANDING = 8;

  virtual bs_tb_axi_if vif;
  virtual bs_tb_sys_if sys;
  bs_tb_scoreboard scoreboard;

  byte unsigned mem[longint unsigned];

  // Knobs
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int b_lat_min = 1;
  int b_lat_max = 1;
  // Bursts of an ID still to be answered with an error, and how many to answer OKAY first
  int error_count[4];
  int error_skip[4];
  // Only bursts at or above this address of an ID are answered with an error
  longint unsigned error_from[4];
  // Stall window: from stall_from up to stall_until the chosen channels are held, awready
  // and wready low or no new bvalid
  longint unsigned stall_from;
  longint unsigned stall_until;
  bit stall_aw;
  bit stall_w;
  bit stall_b;

  // State
  bs_tb_axi_burst aw_queue[$];
  logic [127:0] w_data[$];
  logic w_last[$];
  logic [15:0] w_strb[$];
  bs_tb_axi_burst b_queue[$];
  longint unsigned last_b_ready[4];
  int outstanding;
  bit b_taken;
  int max_seen_outstanding;
  int bursts;
  int beats;
  int error_bursts;
  longint unsigned first_w_cycle;
  longint unsigned last_b_cycle;

  // Previous cycle, for the valid/payload stability rules
  logic prev_awvalid;
  logic prev_awready;
  logic [39:0] prev_awaddr;
  logic [7:0] prev_awlen;
  logic [1:0] prev_awid;
  logic prev_wvalid;
  logic prev_wready;
  logic [127:0] prev_wdata;
  logic prev_wlast;

  function new(virtual bs_tb_axi_if vif, virtual bs_tb_sys_if sys);
    this.vif = vif;
    this.sys = sys;
    reset();
  endfunction

  // Interconnect reset: every burst in progress is forgotten
  function void reset();
    aw_queue.delete();
    w_data.delete();
    w_last.delete();
    w_strb.delete();
    b_queue.delete();
    foreach (last_b_ready[i]) last_b_ready[i] = 0;
    outstanding = 0;
    b_taken = 1'b0;
    prev_awvalid = 1'b0;
    prev_wvalid = 1'b0;
    vif.awready = 1'b0;
    vif.wready = 1'b0;
    vif.bvalid = 1'b0;
    vif.bid = '0;
    vif.bresp = '0;
  endfunction

  function void inject_errors(int id, int skip, int count);
    error_skip[id]  = skip;
    error_count[id] = count;
  endfunction

  function void stall(longint unsigned cycles, bit aw, bit w, bit b);
    stall_from = sys.cycle;
    stall_until = sys.cycle + cycles;
    stall_aw = aw;
    stall_w = w;
    stall_b = b;
  endfunction

  function bit stalled();
    return sys.cycle >= stall_from && sys.cycle < stall_until;
  endfunction

  function bit quiet();
    return aw_queue.size() == 0 && w_data.size() == 0 && b_queue.size() == 0;
  endfunction

  function byte unsigned read_byte(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  task run();
    forever begin
      // Sleep while the channels are idle
      if (quiet() && vif.bvalid !== 1'b1 && vif.awvalid !== 1'b1 && vif.wvalid !== 1'b1) begin
        vif.awready  = 1'b0;
        vif.wready   = 1'b0;
        prev_awvalid = 1'b0;
        prev_wvalid  = 1'b0;
        wait (vif.awvalid === 1'b1 || vif.wvalid === 1'b1);
      end
      @(negedge vif.clk);
      drive();
      #4;
      if (sys.rst_n === 1'b1) sample ();
      else if (vif.awvalid === 1'b1 || vif.wvalid === 1'b1) begin
        bs_tb_log::error("AXI awvalid or wvalid high in reset");
      end
    end
  endtask

  function void drive();
    bit blocked[4];
    vif.awready = ($urandom_range(99) < aw_ready_pct) && !(stall_aw && stalled());
    vif.wready  = ($urandom_range(99) < w_ready_pct) && !(stall_w && stalled());
    if (b_taken || vif.bvalid !== 1'b1) begin
      b_taken = 1'b0;
      vif.bvalid = 1'b0;
      if (stall_b && stalled()) return;
      // Oldest ready response of each ID, in order within the ID
      for (int i = 0; i < b_queue.size(); i++) begin
        bs_tb_axi_burst burst = b_queue[i];
        if (!blocked[burst.id] && burst.b_ready_cycle <= sys.cycle) begin
          vif.bvalid = 1'b1;
          vif.bid = 2'(burst.id);
          vif.bresp = burst.resp;
          break;
        end
        blocked[burst.id] = 1'b1;
      end
    end
  endfunction

  function void sample ();
    // Address channel
    if (prev_awvalid && !prev_awready) begin
      if (vif.awvalid !== 1'b1) bs_tb_log::error("AXI awvalid dropped before awready");
      else if (vif.awaddr !== prev_awaddr || vif.awlen !== prev_awlen || vif.awid !== prev_awid)
        bs_tb_log::error("AXI AW payload changed while waiting");
    end
    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) accept_address();
    prev_awvalid = vif.awvalid;
    prev_awready = vif.awready;
    prev_awaddr = vif.awaddr;
    prev_awlen = vif.awlen;
    prev_awid = vif.awid;

    // Data channel
    if (prev_wvalid && !prev_wready) begin
      if (vif.wvalid !== 1'b1) bs_tb_log::error("AXI wvalid dropped before wready");
      else if (vif.wdata !== prev_wdata || vif.wlast !== prev_wlast)
        bs_tb_log::error("AXI W payload changed while waiting");
    end
    if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
      if (beats == 0 && bursts == 0) first_w_cycle = sys.cycle;
      w_data.push_back(vif.wdata);
      w_last.push_back(vif.wlast);
      w_strb.push_back(vif.wstrb);
      beats++;
    end
    prev_wvalid = vif.wvalid;
    prev_wready = vif.wready;
    prev_wdata  = vif.wdata;
    prev_wlast  = vif.wlast;

    // Response channel
    if (vif.bvalid === 1'b1 && vif.bready === 1'b1) retire_response();

    complete_bursts();
  endfunction

  function void accept_address();
    bs_tb_axi_burst  burst = new();
    longint unsigned addr = 64'(vif.awaddr);
    burst.id = int'(vif.awid);
    burst.addr = addr;
    burst.len = int'(vif.awlen);
    burst.aw_cycle = sys.cycle;
    if (addr[3:0] != 0) bs_tb_log::error($sformatf("AXI awaddr %h not 16-byte aligned", addr));
    if (vif.awsize !== 3'd4) bs_tb_log::error($sformatf("AXI awsize %0d", vif.awsize));
    if (vif.awburst !== 2'b01) bs_tb_log::error($sformatf("AXI awburst %0d", vif.awburst));
    if (vif.awlock !== 1'b0 || vif.awcache !== 4'b0011 || vif.awprot !== 3'b000 ||
        vif.awqos !== 4'd0)
      bs_tb_log::error("AXI awlock, awcache, awprot or awqos not as specified");
    if (burst.len + 1 > REC_BEATS)
      bs_tb_log::error($sformatf("AXI burst of %0d beats", burst.len + 1));
    if ((addr % 4096) + 64'((burst.len + 1) * 16) > 4096)
      bs_tb_log::error($sformatf("AXI burst at %h of %0d beats crosses 4 KB", addr, burst.len + 1));
    aw_queue.push_back(burst);
    outstanding++;
    if (outstanding > max_seen_outstanding) max_seen_outstanding = outstanding;
    if (outstanding > MAX_OUTSTANDING)
      bs_tb_log::error($sformatf("AXI %0d bursts outstanding", outstanding));
  endfunction

  function void complete_bursts();
    while (aw_queue.size() > 0 && w_data.size() >= aw_queue[0].len + 1) begin
      bs_tb_axi_burst burst = aw_queue.pop_front();
      int latency = $urandom_range(b_lat_max, b_lat_min);
      for (int i = 0; i <= burst.len; i++) begin
        logic [127:0] data = w_data.pop_front();
        logic last = w_last.pop_front();
        logic [15:0] strobe = w_strb.pop_front();
        if (last !== (i == burst.len))
          bs_tb_log::error($sformatf("AXI wlast %0d on beat %0d of %0d", last, i, burst.len + 1));
        if (strobe !== 16'hFFFF) bs_tb_log::error($sformatf("AXI wstrb %h", strobe));
        burst.data.push_back(data);
      end
      burst.w_cycle = sys.cycle;
      burst.resp = RESP_OKAY;
      if (error_count[burst.id] > 0 && burst.addr >= error_from[burst.id]) begin
        if (error_skip[burst.id] > 0) error_skip[burst.id]--;
        else begin
          burst.resp = RESP_SLVERR;
          error_count[burst.id]--;
          error_bursts++;
        end
      end
      if (burst.resp == RESP_OKAY) begin
        foreach (burst.data[i]) begin
          for (int b = 0; b < 16; b++) mem[burst.addr+64'(16*i+b)] = burst.data[i][8*b+:8];
        end
      end
      burst.b_ready_cycle = sys.cycle + 64'(latency);
      if (burst.b_ready_cycle <= last_b_ready[burst.id])
        burst.b_ready_cycle = last_b_ready[burst.id] + 1;
      last_b_ready[burst.id] = burst.b_ready_cycle;
      b_queue.push_back(burst);
      bursts++;
      if (scoreboard != null) scoreboard.on_burst(burst);
    end
  endfunction

  function void retire_response();
    int index = -1;
    for (int i = 0; i < b_queue.size(); i++) begin
      if (b_queue[i].id == int'(vif.bid)) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      bs_tb_log::error("AXI response without a burst");
      b_taken = 1'b1;
      return;
    end
    begin
      bs_tb_axi_burst burst = b_queue[index];
      b_queue.delete(index);
      burst.b_cycle = sys.cycle;
      last_b_cycle  = sys.cycle;
      outstanding--;
      b_taken = 1'b1;
      if (scoreboard != null) scoreboard.on_response(burst);
    end
  endfunction
endclass
