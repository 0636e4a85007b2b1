// Register file testbench: APB master, event drivers for the statistics and interrupts,
// and a reference of the register map written from the interface description.
module tb_regs;
  import bs_pkg::*;

  localparam int NUM_STREAMS = 4;
  localparam int NUM_ENGINES = 3;
  localparam int NUM_SOURCES = NUM_STREAMS + NUM_ENGINES + 1;
  localparam int NUM_STATS = 23;
  localparam int NUM_BASE_STATS = 17;
  localparam int NUM_SHADOW = 22;
  localparam int MATCH_PTS = 2560;
  localparam int HIST = 16;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                                          psel;
  logic                                          penable;
  logic                                          pwrite;
  logic        [ APB_ADDR_W-1:0]                 paddr;
  logic        [ APB_DATA_W-1:0]                 pwdata;
  logic        [            3:0]                 pstrb;
  logic        [            2:0]                 pprot;
  logic        [ APB_DATA_W-1:0]                 prdata;
  logic                                          pready;
  logic                                          pslverr;
  bs_cfg_t     [NUM_STREAMS-1:0][           1:0] cfg;
  logic        [NUM_STREAMS-1:0]                 arm_pending;
  logic        [NUM_STREAMS-1:0]                 epoch_switch;
  logic        [NUM_STREAMS-1:0][   EPOCH_W-1:0] in_epoch;
  logic        [NUM_STREAMS-1:0][   EPOCH_W-1:0] out_epoch;
  logic                                          halt;
  logic                                          sched_idle;
  logic                                          wr_idle;
  logic        [NUM_STREAMS-1:0]                 cons_wr;
  logic        [NUM_STREAMS-1:0][RING_IDX_W-1:0] cons_wr_idx;
  logic        [NUM_STREAMS-1:0][   EPOCH_W-1:0] cons_wr_epoch;
  logic        [NUM_STREAMS-1:0][RING_IDX_W-1:0] prod_idx;
  logic        [NUM_STREAMS-1:0][RING_IDX_W-1:0] cons_idx;
  logic        [NUM_STREAMS-1:0][   EPOCH_W-1:0] ring_epoch;
  bs_iig_evt_t [NUM_STREAMS-1:0]                 iig_evt;
  logic        [NUM_STREAMS-1:0]                 det_overrun;
  bs_adm_evt_t [NUM_STREAMS-1:0]                 adm_evt;
  logic        [NUM_STREAMS-1:0][    RESP_W-1:0] threshold;
  bs_resolve_t [NUM_STREAMS-1:0]                 sched_resolve;
  bs_resolve_t [NUM_ENGINES-1:0]                 eng_resolve;
  bs_resolve_t                                   wr_resolve;
  logic        [NUM_STREAMS-1:0]                 frame_done;
  logic        [NUM_STREAMS-1:0]                 ring_full_evt;
  logic        [NUM_STREAMS-1:0]                 ring_thresh;
  logic        [NUM_STREAMS-1:0]                 out_error;
  logic        [NUM_ENGINES-1:0]                 eng_busy;
  logic        [NUM_STREAMS-1:0]                 irq;
  logic                                          match_idle;
  logic        [NUM_STREAMS-1:0]                 match_not_stored;
  logic        [NUM_STREAMS-1:0]                 match_done;

  bs_mring_if mring ();

  bs_regs #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_ENGINES(NUM_ENGINES),
      .MAX_WIDTH  (1280),
      .MAX_HEIGHT (800),
      .ORIENT_EN  (1'b1),
      .OCTAVE2_EN (1'b1),
      .DET_LANES  (2),
      .QUEUE_DEPTH(16),
      .MATCH_PTS  (MATCH_PTS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .cfg             (cfg),
      .arm_pending     (arm_pending),
      .epoch_switch    (epoch_switch),
      .in_epoch        (in_epoch),
      .out_epoch       (out_epoch),
      .halt            (halt),
      .sched_idle      (sched_idle),
      .wr_idle         (wr_idle),
      .cons_wr         (cons_wr),
      .cons_wr_idx     (cons_wr_idx),
      .cons_wr_epoch   (cons_wr_epoch),
      .prod_idx        (prod_idx),
      .cons_idx        (cons_idx),
      .ring_epoch      (ring_epoch),
      .iig_evt         (iig_evt),
      .det_overrun     (det_overrun),
      .adm_evt         (adm_evt),
      .threshold       (threshold),
      .sched_resolve   (sched_resolve),
      .eng_resolve     (eng_resolve),
      .wr_resolve      (wr_resolve),
      .frame_done      (frame_done),
      .ring_full_evt   (ring_full_evt),
      .ring_thresh     (ring_thresh),
      .out_error       (out_error),
      .eng_busy        (eng_busy),
      .irq             (irq),
      .mring           (mring),
      .match_idle      (match_idle),
      .match_not_stored(match_not_stored),
      .match_done      (match_done)
  );

  longint cycle;
  int unsigned seed;
  string group;
  int checks;

  task automatic fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1);
  endtask

  function automatic int urand(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog");
  end

  function automatic logic [11:0] sreg(input int k, input int offset);
    return 12'(256 * (k + 1) + offset);
  endfunction

  // ---------------------------------------------------------------------------
  // APB master. Inputs change at the falling edge, outputs are taken at the rising edge
  // that completes the transfer.

  longint last_setup;

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits = 0;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    last_setup = cycle;
    @(negedge clk);
    penable = 1'b1;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
      if (waits > 4) fail("pready stuck low");
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF,
                    input bit expect_err = 1'b0);
    logic [31:0] unused;
    bit err;
    apb(1'b1, addr, data, strb, unused, err);
    if (err != expect_err)
      fail($sformatf("write %h: pslverr %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, input bit expect_err = 1'b0);
    bit err;
    apb(1'b0, addr, '0, 4'h0, data, err);
    if (err != expect_err)
      fail($sformatf("read %h: pslverr %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic expect_rd(input logic [11:0] addr, input logic [31:0] value,
                           input string what = "");
    logic [31:0] data;
    rd(addr, data);
    checks++;
    if (data !== value) fail($sformatf("read %h %s: %h, expected %h", addr, what, data, value));
  endtask

  // ---------------------------------------------------------------------------
  // Reference of the shadow registers

  typedef struct {
    logic [31:0] value;
    logic [31:0] mask;
    logic [31:0] reset;
  } shadow_reg_t;

  shadow_reg_t shadow_def[NUM_SHADOW];
  logic [31:0] shadow_val[NUM_STREAMS][NUM_SHADOW];

  // Shadow registers 0 to 17 sit at 4 * i, the match settings at 0xC4 to 0xD0
  function automatic int shadow_offset(input int i);
    return (i < 18) ? 4 * i : 'hC4 + 4 * (i - 18);
  endfunction

  function automatic void define_shadow();
    logic [31:0] masks[NUM_SHADOW] = '{
        32'h0000_0003,
        32'h0FFF_0FFF,
        32'h0000_FFFF,
        32'h0000_00FF,
        32'hFFFF_FFFF,
        32'h0000_1F1F,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'h0000_001F,
        32'hFFFF_FFF0,
        32'h0000_00FF,
        32'h0000_FFFF,
        32'h0000_FFFF,
        32'hFFFF_FFFF,
        32'h0000_00FF,
        32'hFFFF_FFFF,
        32'h0000_00FF,
        32'hFFFF_FF73,
        32'hFFFF_FFF0,
        32'h0000_00FF,
        32'h0000_FFFF
    };
    for (int i = 0; i < NUM_SHADOW; i++) begin
      shadow_def[i].mask  = masks[i];
      shadow_def[i].reset = (i == 3) ? 32'h1 : (i == 5) ? 32'h0101 : 32'h0;
    end
  endfunction

  function automatic bs_cfg_t expected_cfg(input int k);
    bs_cfg_t c;
    c.enable = shadow_val[k][0][0];
    c.upright = shadow_val[k][0][1];
    c.width = shadow_val[k][1][11:0];
    c.height = shadow_val[k][1][27:16];
    c.line_period = shadow_val[k][2][15:0];
    c.weight = shadow_val[k][3][7:0];
    c.min_pts = shadow_val[k][4][15:0];
    c.max_pts = shadow_val[k][4][31:16];
    c.grid_x = shadow_val[k][5][4:0];
    c.grid_y = shadow_val[k][5][12:8];
    c.th_init = shadow_val[k][6];
    c.th_min = shadow_val[k][7];
    c.th_max = shadow_val[k][8];
    c.th_gain = shadow_val[k][9][4:0];
    c.ring_base = {shadow_val[k][11][7:0], shadow_val[k][10]};
    c.ring_records = shadow_val[k][12][15:0];
    c.ring_thresh = shadow_val[k][13][15:0];
    c.win_base = {shadow_val[k][15][7:0], shadow_val[k][14]};
    c.win_limit = {shadow_val[k][17][7:0], shadow_val[k][16]};
    c.match_enable = shadow_val[k][18][0];
    c.match_sign = shadow_val[k][18][1];
    c.match_shift = shadow_val[k][18][6:4];
    c.match_radius = shadow_val[k][18][15:8];
    c.match_visit_max = shadow_val[k][18][23:16];
    c.match_ratio = shadow_val[k][18][31:24];
    c.match_base = {shadow_val[k][20][7:0], shadow_val[k][19]};
    c.match_size = shadow_val[k][21][15:0];
    return c;
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // MATCH_CFG fields written out of range are stored as the nearest value in range. A field
  // whose byte strobe is low is not written, so it keeps its value.
  function automatic logic [31:0] match_cfg_clamp(input logic [31:0] value, input logic [3:0] strb);
    logic [31:0] v = value;
    if (strb[0] && v[6:4] < 3'd5) v[6:4] = 3'd5;
    if (strb[1] && v[15:8] == 8'd0) v[15:8] = 8'd1;
    if (strb[2] && v[23:16] == 8'd0) v[23:16] = 8'd1;
    if (strb[2] && v[23:16] > 8'd128) v[23:16] = 8'd128;
    return v;
  endfunction

  task automatic shadow_write(input int k, input int i, input logic [31:0] data,
                              input logic [3:0] strb);
    logic [31:0] m = strobe_mask(strb) & shadow_def[i].mask;
    wr(sreg(k, shadow_offset(i)), data, strb);
    shadow_val[k][i] = (shadow_val[k][i] & ~m) | (data & m);
    if (i == 18) shadow_val[k][i] = match_cfg_clamp(shadow_val[k][i], strb);
  endtask

  // ---------------------------------------------------------------------------
  // Event drivers and the statistics reference

  bit events_on;
  longint cum[NUM_STREAMS][NUM_STATS];
  longint cum_hist[HIST][NUM_STREAMS][NUM_STATS];
  longint base[NUM_STREAMS][NUM_STATS];
  longint snap[NUM_STREAMS][NUM_STATS];
  longint busy_cum[NUM_ENGINES];
  longint busy_hist[HIST][NUM_ENGINES];

  localparam bs_reason_e REASONS[7] = '{
      RSN_EMITTED,
      RSN_DEADLINE,
      RSN_RING_FULL,
      RSN_ROW_LOST,
      RSN_STALE,
      RSN_WINDOW,
      RSN_BUS_ERROR
  };

  // Statistics 0 to 16 sit at 0x80 + 4 * i, the match statistics at 0xE4 to 0xF8
  function automatic int stat_reg(input int i);
    return (i < NUM_BASE_STATS) ? 'h80 + 4 * i : 'hE4 + 4 * (i - NUM_BASE_STATS);
  endfunction

  function automatic int stat_of_reason(input bs_reason_e r);
    case (r)
      RSN_EMITTED: return 5;
      RSN_DEADLINE: return 6;
      RSN_RING_FULL: return 7;
      RSN_ROW_LOST: return 8;
      RSN_STALE: return 9;
      RSN_WINDOW: return 10;
      RSN_BUS_ERROR: return 11;
      default: return -1;
    endcase
  endfunction

  function automatic bs_resolve_t random_resolve(input int pct);
    bs_resolve_t r;
    r = '0;
    if (urand(0, 99) < pct) begin
      r.valid  = 1'b1;
      r.stream = STREAM_W'(urand(0, NUM_STREAMS - 1));
      r.frame  = FTAG_W'($urandom);
      r.epoch  = EPOCH_W'($urandom);
      r.reason = REASONS[urand(0, 6)];
    end
    return r;
  endfunction

  function automatic void count_resolve(input bs_resolve_t r);
    if (r.valid) cum[r.stream][stat_of_reason(r.reason)]++;
  endfunction

  // Random events, merged with the ones the directed tests drive by hand
  bs_iig_evt_t [NUM_STREAMS-1:0] auto_iig;
  bs_adm_evt_t [NUM_STREAMS-1:0] auto_adm;
  bs_resolve_t [NUM_STREAMS-1:0] auto_sched;
  bs_resolve_t [NUM_ENGINES-1:0] auto_eng;
  bs_resolve_t                   auto_wr;
  logic        [NUM_STREAMS-1:0] auto_overrun;
  logic        [NUM_STREAMS-1:0] auto_frame_done;
  logic        [NUM_STREAMS-1:0] auto_ring_full;
  logic        [NUM_ENGINES-1:0] auto_busy;
  bs_resolve_t                   man_wr;
  bs_resolve_t [NUM_ENGINES-1:0] man_eng;
  logic        [NUM_STREAMS-1:0] man_overrun;
  logic        [NUM_STREAMS-1:0] man_frame_done;
  logic        [NUM_STREAMS-1:0] man_out_error;

  // Match ring state and entry events, index 0 to 5 in statistics order from 17
  localparam int NUM_MATCH_EVENTS = 6;
  logic        [NUM_MATCH_EVENTS-1:0][NUM_STREAMS-1:0] auto_match;
  logic        [NUM_MATCH_EVENTS-1:0][NUM_STREAMS-1:0] man_match;
  logic        [NUM_STREAMS-1:0]                       man_match_done;
  logic        [NUM_STREAMS-1:0][RING_IDX_W-1:0]       match_prod;
  logic        [NUM_STREAMS-1:0][RING_IDX_W-1:0]       match_cons;
  logic        [NUM_STREAMS-1:0][   EPOCH_W-1:0]       match_epoch;
  logic        [NUM_STREAMS-1:0][  RING_IDX_W:0]       match_fill;
  logic        [NUM_STREAMS-1:0]                       match_full;
  logic        [NUM_MATCH_EVENTS-1:0][NUM_STREAMS-1:0] match_evt;

  always_comb begin
    iig_evt = auto_iig;
    adm_evt = auto_adm;
    sched_resolve = auto_sched;
    for (int e = 0; e < NUM_ENGINES; e++) eng_resolve[e] = man_eng[e].valid ? man_eng[e] : auto_eng[e];
    wr_resolve = man_wr.valid ? man_wr : auto_wr;
    det_overrun = auto_overrun | man_overrun;
    frame_done = auto_frame_done | man_frame_done;
    ring_full_evt = auto_ring_full;
    eng_busy = auto_busy;
    out_error = man_out_error;
    match_evt = auto_match | man_match;
    mring.written = match_evt[0];
    mring.found = match_evt[1];
    match_not_stored = match_evt[2];
    mring.drop_full = match_evt[3];
    mring.drop_window = match_evt[4];
    mring.drop_bus = match_evt[5];
    match_done = man_match_done;
    mring.prod_idx = match_prod;
    mring.cons_idx = match_cons;
    mring.ring_epoch = match_epoch;
    mring.fill = match_fill;
    mring.full = match_full;
  end

  always @(negedge clk) begin
    auto_iig <= '0;
    auto_adm <= '0;
    auto_sched <= '0;
    auto_eng <= '0;
    auto_wr <= '0;
    auto_overrun <= '0;
    auto_frame_done <= '0;
    auto_ring_full <= '0;
    auto_busy <= '0;
    auto_match <= '0;
    if (events_on && rst_n) begin
      for (int i = 0; i < NUM_MATCH_EVENTS; i++) begin
        for (int k = 0; k < NUM_STREAMS; k++) auto_match[i][k] <= (urand(0, 99) < 20);
      end
      for (int k = 0; k < NUM_STREAMS; k++) begin
        auto_iig[k] <= bs_iig_evt_t'(urand(0, 99) < 10 ? $urandom : 0);
        auto_adm[k] <= bs_adm_evt_t'(urand(0, 99) < 50 ? $urandom : 0);
        auto_sched[k] <= random_resolve(30);
        auto_overrun[k] <= (urand(0, 99) < 5);
        auto_frame_done[k] <= (urand(0, 99) < 5);
        auto_ring_full[k] <= (urand(0, 99) < 5);
      end
      for (int e = 0; e < NUM_ENGINES; e++) begin
        auto_eng[e]  <= random_resolve(30);
        auto_busy[e] <= (urand(0, 99) < 60);
      end
      auto_wr <= random_resolve(30);
    end
  end

  // Reference counts, taken from the inputs as the register file samples them. The value
  // stored at index c holds every event of cycles up to c.
  always @(posedge clk) begin
    int j;
    j = int'(cycle % HIST);
    if (rst_n) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        cum[k][0] += adm_evt[k].candidate;
        cum[k][1] += adm_evt[k].admitted;
        cum[k][2] += adm_evt[k].rej_cell;
        cum[k][3] += adm_evt[k].rej_frame;
        cum[k][4] += adm_evt[k].rej_queue;
        cum[k][12] += ring_full_evt[k];
        cum[k][13] += iig_evt[k].ingress_err;
        cum[k][14] += iig_evt[k].timing_err;
        cum[k][15] += det_overrun[k];
        cum[k][16] += frame_done[k];
        for (int i = 0; i < NUM_MATCH_EVENTS; i++) cum[k][NUM_BASE_STATS+i] += match_evt[i][k];
        count_resolve(sched_resolve[k]);
      end
      for (int e = 0; e < NUM_ENGINES; e++) begin
        count_resolve(eng_resolve[e]);
        busy_cum[e] += eng_busy[e];
      end
      count_resolve(wr_resolve);
    end
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int i = 0; i < NUM_STATS; i++) cum_hist[j][k][i] = cum[k][i];
    end
    for (int e = 0; e < NUM_ENGINES; e++) busy_hist[j][e] = busy_cum[e];
  end

  // Expected counter value for a read whose setup phase is in cycle s
  function automatic longint stat_at(input longint s, input int k, input int i);
    return cum_hist[int'((s-2)%HIST)][k][i] - base[k][i];
  endfunction

  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_reset_values();
    expect_rd(12'h000, 32'h4253_5246, "ID");
    expect_rd(12'h004, 32'h0001_0001, "VERSION");
    expect_rd(12'h008, 32'h0010_0B34, "PARAM0");
    expect_rd(12'h00C, 32'h0320_0500, "PARAM1");
    expect_rd(12'h01C, 32'(MATCH_PTS), "PARAM2");
    expect_rd(12'h010, 32'h0, "CTRL");
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int i = 0; i < NUM_SHADOW; i++) begin
        expect_rd(sreg(k, shadow_offset(i)), shadow_def[i].reset, "shadow reset");
      end
      expect_rd(sreg(k, 'h48), 0, "ARM");
      expect_rd(sreg(k, 'h4C), 0, "EPOCH");
      expect_rd(sreg(k, 'h50), 0, "RING_PROD");
      expect_rd(sreg(k, 'h54), 0, "RING_CONS");
      expect_rd(sreg(k, 'h58), 0, "RING_STATUS");
      expect_rd(sreg(k, 'h5C), 0, "RING_FINAL");
      expect_rd(sreg(k, 'h60), 0, "IRQ_STATUS");
      expect_rd(sreg(k, 'h64), 0, "IRQ_ENABLE");
      expect_rd(sreg(k, 'h68), 0, "ERR_STATUS");
      expect_rd(sreg(k, 'h7C), 0, "STAT_CLEAR");
      expect_rd(sreg(k, 'hD4), 0, "MATCH_PROD");
      expect_rd(sreg(k, 'hD8), 0, "MATCH_CONS");
      expect_rd(sreg(k, 'hDC), 0, "MATCH_STATUS");
      for (int i = 0; i < NUM_STATS; i++) expect_rd(sreg(k, stat_reg(i)), 0, "statistics");
      if (cfg[k] != '0 || arm_pending[k]) fail("active banks not zero after reset");
    end
    if (irq != '0 || halt || cons_wr != '0 || mring.cons_wr != '0) begin
      fail("outputs not idle after reset");
    end
  endtask

  task automatic test_decode_errors();
    logic [31:0] data;
    wr(12'h000, 32'h1, 4'hF, 1'b1);
    wr(sreg(0, 'h50), 32'h1, 4'hF, 1'b1);
    wr(sreg(1, 'h80), 32'h1, 4'hF, 1'b1);
    wr(12'h01C, 32'h1, 4'hF, 1'b1);
    rd(12'h02C, data, 1'b1);
    if (data != 0) fail("unmapped read not zero");
    rd(sreg(2, 'h70), data, 1'b1);
    for (int k = 0; k < NUM_STREAMS; k++) begin
      rd(sreg(k, 'hE0), data, 1'b1);
      if (data != 0) fail("read of 0xE0 not zero");
      rd(sreg(k, 'hFC), data, 1'b1);
      if (data != 0) fail("read of 0xFC not zero");
      wr(sreg(k, 'hE0), 32'h1, 4'hF, 1'b1);
      wr(sreg(k, 'hFC), 32'h1, 4'hF, 1'b1);
    end
    wr(sreg(1, 'hD4), 32'h1, 4'hF, 1'b1);
    wr(sreg(1, 'hDC), 32'h1, 4'hF, 1'b1);
    for (int i = NUM_BASE_STATS; i < NUM_STATS; i++) wr(sreg(2, stat_reg(i)), 32'h1, 4'hF, 1'b1);
    rd(12'h500, data, 1'b1);
    wr(12'h5FC, 32'h1, 4'hF, 1'b1);
    expect_rd(12'h000, 32'h4253_5246, "ID after a write");
  endtask

  // Random shadow writes with strobes, read back
  task automatic test_shadow();
    for (int n = 0; n < 300; n++) begin
      int k = urand(0, NUM_STREAMS - 1);
      int i = urand(0, NUM_SHADOW - 1);
      shadow_write(k, i, $urandom, 4'(urand(0, 15)));
      if (urand(0, 3) == 0) begin
        k = urand(0, NUM_STREAMS - 1);
        i = urand(0, NUM_SHADOW - 1);
        expect_rd(sreg(k, shadow_offset(i)), shadow_val[k][i], "shadow");
      end
    end
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int i = 0; i < NUM_SHADOW; i++) begin
        expect_rd(sreg(k, shadow_offset(i)), shadow_val[k][i], "shadow");
      end
      if (cfg[k] != '0) fail("shadow writes reached an active bank");
    end
  endtask

  // Ingress takes an arm at a start of frame, and its epoch moves on at the end of the cycle
  task automatic take_arm(input int k);
    @(negedge clk);
    epoch_switch[k] = 1'b1;
    @(negedge clk);
    epoch_switch[k] = 1'b0;
    in_epoch[k] = in_epoch[k] + 1'b1;
  endtask

  task automatic test_arm();
    bs_cfg_t old_bank;
    logic [31:0] data;
    int k = 2;
    int new_bank;

    // Armed set is copied into the bank of the new epoch
    for (int i = 0; i < NUM_SHADOW; i++) shadow_write(k, i, $urandom, 4'hF);
    wr(sreg(k, 'h48), 32'h1);
    expect_rd(sreg(k, 'h48), 1, "ARM pending");
    if (!arm_pending[k]) fail("arm_pending low with the stream armed");
    new_bank = 1 - int'(out_epoch[k][0]);
    old_bank = cfg[k][1-new_bank];
    take_arm(k);
    if (cfg[k][new_bank] != expected_cfg(k)) fail("armed settings not in the new bank");
    if (cfg[k][1-new_bank] != old_bank) fail("old bank changed");
    expect_rd(sreg(k, 'h48), 0, "ARM taken");
    expect_rd(sreg(k, 'h4C), {22'd0, out_epoch[k], 6'd0, in_epoch[k]}, "EPOCH");

    // While the old epoch drains, an arm waits
    for (int i = 0; i < NUM_SHADOW; i++) shadow_write(k, i, $urandom, 4'hF);
    wr(sreg(k, 'h48), 32'h1);
    repeat (3) @(posedge clk);
    if (arm_pending[k]) fail("arm_pending while the previous switch drains");
    @(negedge clk);
    out_epoch[k] = in_epoch[k];
    @(negedge clk);
    if (!arm_pending[k]) fail("arm_pending low after the drain");

    // A shadow write on the edge of the copy: the bank takes the old value
    new_bank = 1 - int'(out_epoch[k][0]);
    fork
      begin
        @(negedge clk);
        @(negedge clk);
        epoch_switch[k] = 1'b1;
        @(negedge clk);
        epoch_switch[k] = 1'b0;
        in_epoch[k] = in_epoch[k] + 1'b1;
      end
      begin
        bs_cfg_t prior = expected_cfg(k);
        logic [31:0] unused;
        bit err;
        // setup in the cycle before the switch, access phase in the switch cycle
        @(negedge clk);
        #0;
        apb_access_at_switch(k, unused, err);
        if (cfg[k][new_bank] != prior) fail("bank did not take the value from before the write");
      end
    join
    expect_rd(sreg(k, 'h4), shadow_val[k][1], "shadow after the copy edge");

    // An arm written in the cycle of a start of frame that takes an earlier arm stays set
    @(negedge clk);
    out_epoch[k] = in_epoch[k];
    wr(sreg(k, 'h48), 32'h1);
    fork
      begin
        @(negedge clk);
        @(negedge clk);
        epoch_switch[k] = 1'b1;
        @(negedge clk);
        epoch_switch[k] = 1'b0;
        in_epoch[k] = in_epoch[k] + 1'b1;
      end
      begin
        logic [31:0] unused;
        bit err;
        apb(1'b1, sreg(k, 'h48), 32'h1, 4'hF, unused, err);
      end
    join
    expect_rd(sreg(k, 'h48), 1, "second arm kept");
    @(negedge clk);
    out_epoch[k] = in_epoch[k];
    take_arm(k);
    expect_rd(sreg(k, 'h48), 0, "second arm taken");

    // Stream 0 has never been armed, so it is still disabled
    if (cfg[0][0].enable || cfg[0][1].enable) fail("stream enabled without an arm");
    rd(sreg(k, 'h48), data);
  endtask

  // Write of SIZE whose access phase is the cycle of the switch pulse
  task automatic apb_access_at_switch(input int k, output logic [31:0] rdata, output bit err);
    logic [31:0] value = $urandom;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = sreg(k, 'h4);
    pwdata = value;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    shadow_val[k][1] = value & shadow_def[1].mask;
  endtask

  task automatic test_ring();
    int k = 1;
    logic [31:0] data;
    bit seen;
    // Output bank with N = 100
    shadow_write(k, 12, 100, 4'hF);
    wr(sreg(k, 'h48), 32'h1);
    take_arm(k);
    @(negedge clk);
    out_epoch[k]  = in_epoch[k];
    prod_idx[k]   = 150;
    cons_idx[k]   = 30;
    ring_epoch[k] = 2'd1;
    repeat (3) @(posedge clk);
    expect_rd(sreg(k, 'h50), {14'd0, 2'd1, 16'd150}, "RING_PROD");
    expect_rd(sreg(k, 'h54), {14'd0, 2'd1, 16'd30}, "RING_CONS read");
    expect_rd(sreg(k, 'h58), 32'd120, "RING_STATUS fill");
    @(negedge clk);
    prod_idx[k] = 10;
    cons_idx[k] = 110;
    repeat (3) @(posedge clk);
    expect_rd(sreg(k, 'h58), {7'd0, 1'b1, 7'd0, 17'd100}, "RING_STATUS full across the wrap");

    // Consumer write is passed with its epoch
    seen = 1'b0;
    fork
      wr(sreg(k, 'h54), {14'd0, 2'd1, 16'd77}, 4'hF);
      begin
        repeat (6) begin
          @(posedge clk);
          if (cons_wr[k]) begin
            seen = 1'b1;
            if (cons_wr_idx[k] != 77 || cons_wr_epoch[k] != 1) fail("consumer write payload");
          end
          if (cons_wr[1-k]) fail("consumer write on the wrong stream");
        end
      end
    join
    if (!seen) fail("consumer write not passed on");

    // The old ring's final producer index is kept when the ring epoch changes
    @(negedge clk);
    prod_idx[k] = 540;
    @(negedge clk);
    @(negedge clk);
    prod_idx[k]   = 0;
    cons_idx[k]   = 0;
    ring_epoch[k] = 2'd3;
    repeat (3) @(posedge clk);
    expect_rd(sreg(k, 'h5C), {14'd0, 2'd1, 16'd540}, "RING_FINAL");
    expect_rd(sreg(k, 'h50), {14'd0, 2'd3, 16'd0}, "RING_PROD of the new ring");
    rd(sreg(k, 'h58), data);
    if (data[16:0] != 0) fail("fill of the new ring");
  endtask

  // Interrupt status, enable, W1C against an event in the same cycle
  task automatic test_irq();
    int k = 3;
    logic [31:0] data;
    wr(sreg(k, 'h64), 32'h7);
    @(negedge clk);
    man_frame_done[k] = 1'b1;
    @(negedge clk);
    man_frame_done[k] = 1'b0;
    @(negedge clk);
    if (!irq[k]) fail("irq low after frame done");
    expect_rd(sreg(k, 'h60), 32'h1, "FRAME_DONE");
    wr(sreg(k, 'h60), 32'h1);
    repeat (2) @(negedge clk);
    if (irq[k]) fail("irq high after clearing");
    expect_rd(sreg(k, 'h60), 32'h0, "cleared");

    // W1C on the cycle of a new event keeps the bit
    fork
      wr(sreg(k, 'h60), 32'h1);
      begin
        @(negedge clk);
        @(negedge clk);
        man_frame_done[k] = 1'b1;
        @(negedge clk);
        man_frame_done[k] = 1'b0;
      end
    join
    expect_rd(sreg(k, 'h60), 32'h1, "event on the clearing edge kept");
    wr(sreg(k, 'h60), 32'h1);

    // Ring threshold follows the level
    @(negedge clk);
    ring_thresh[k] = 1'b1;
    repeat (2) @(negedge clk);
    wr(sreg(k, 'h60), 32'h2);
    expect_rd(sreg(k, 'h60), 32'h2, "RING_THRESH set again while the level is high");
    @(negedge clk);
    ring_thresh[k] = 1'b0;
    wr(sreg(k, 'h60), 32'h2);
    expect_rd(sreg(k, 'h60), 32'h0, "RING_THRESH cleared below the level");

    // Errors
    @(negedge clk);
    man_wr = '{valid: 1'b1, stream: STREAM_W'(k), frame: '0, epoch: '0, reason: RSN_WINDOW};
    man_out_error[k] = 1'b1;
    @(negedge clk);
    man_wr = '0;
    man_out_error[k] = 1'b0;
    man_overrun[k] = 1'b1;
    @(negedge clk);
    man_overrun[k] = 1'b0;
    expect_rd(sreg(k, 'h68), 32'h0C, "ERR_STATUS");
    expect_rd(sreg(k, 'h60), 32'h4, "ERROR");
    wr(sreg(k, 'h68), 32'h04);
    expect_rd(sreg(k, 'h68), 32'h08, "ERR_STATUS after W1C");
    wr(sreg(k, 'h60), 32'h4, 4'h1);
    expect_rd(sreg(k, 'h60), 32'h0, "ERROR cleared");
    wr(sreg(k, 'h64), 32'h0, 4'h1);
    rd(sreg(k, 'h64), data);
    if (data != 0) fail("IRQ_ENABLE write");
    // Clear the window bit so that later tests start clean
    wr(sreg(k, 'h68), 32'h1F);
  endtask

  // Read-write registers outside the shadow set keep every byte whose strobe is low, and an
  // arm needs the strobe of byte 0
  task automatic test_rw_strobes();
    for (int k = 0; k < NUM_STREAMS; k++) begin
      wr(sreg(k, 'h64), 32'hF);
      wr(sreg(k, 'h64), 32'h0, 4'hE);
      expect_rd(sreg(k, 'h64), 32'hF, "IRQ_ENABLE with byte 0 not strobed");
      wr(sreg(k, 'h64), 32'h0, 4'h0);
      expect_rd(sreg(k, 'h64), 32'hF, "IRQ_ENABLE with no strobe");

      // The kept enable still raises irq
      @(negedge clk);
      man_frame_done[k] = 1'b1;
      @(negedge clk);
      man_frame_done[k] = 1'b0;
      @(negedge clk);
      if (!irq[k]) fail($sformatf("stream %0d irq low with FRAME_DONE enabled", k));
      wr(sreg(k, 'h60), 32'h1);

      wr(sreg(k, 'h64), 32'hA, 4'h1);
      expect_rd(sreg(k, 'h64), 32'hA, "IRQ_ENABLE byte 0");
      wr(sreg(k, 'h64), 32'h0);
      expect_rd(sreg(k, 'h64), 32'h0, "IRQ_ENABLE cleared");

      wr(sreg(k, 'h48), 32'h1, 4'hE);
      expect_rd(sreg(k, 'h48), 32'h0, "ARM with byte 0 not strobed");
      if (arm_pending[k]) fail($sformatf("stream %0d armed without the strobe of byte 0", k));
    end

    wr(12'h010, 32'h1);
    wr(12'h010, 32'h0, 4'hE);
    expect_rd(12'h010, 32'h1, "CTRL with byte 0 not strobed");
    if (!halt) fail("HALT lost to a write without the strobe of byte 0");
    wr(12'h010, 32'h0, 4'h1);
    expect_rd(12'h010, 32'h0, "CTRL cleared");
  endtask

  // Counters under traffic, snapshot consistency, clear, busy counters
  task automatic test_stats();
    logic [31:0] data;
    longint s;
    events_on = 1'b1;
    for (int round = 0; round < 40; round++) begin
      int k = urand(0, NUM_STREAMS - 1);
      repeat (urand(0, 30)) @(posedge clk);
      rd(sreg(k, 'h80), data);
      s = last_setup;
      for (int i = 0; i < NUM_STATS; i++) snap[k][i] = stat_at(s, k, i);
      checks++;
      if (data != 32'(snap[k][0])) begin
        fail($sformatf("stream %0d candidates %0d, expected %0d", k, data, snap[k][0]));
      end
      for (int n = 0; n < 4; n++) begin
        int i = urand(1, NUM_STATS - 1);
        expect_rd(sreg(k, stat_reg(i)), 32'(snap[k][i]), $sformatf("statistic %0d", i));
      end
    end

    // Engine busy snapshot with the cycle counter
    rd(12'h018, data);
    s = last_setup;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      expect_rd(12'h020 + 12'(4 * e), 32'(busy_hist[int'((s-2)%HIST)][e]), "ENG_BUSY");
    end

    // Clear with traffic stopped
    events_on = 1'b0;
    repeat (4) @(posedge clk);
    wr(sreg(0, 'h7C), 32'h1);
    for (int i = 0; i < NUM_STATS; i++) base[0][i] = cum[0][i];
    expect_rd(sreg(0, 'h80), 0, "candidates after clear");
    for (int i = 1; i < NUM_STATS; i++) expect_rd(sreg(0, stat_reg(i)), 0, "after clear");
    rd(sreg(1, 'h80), data);
    if (data != 32'(stat_at(last_setup, 1, 0))) fail("clear of stream 0 reached stream 1");
  endtask

  // A record resolved by the writer and lost points resolved by engines in one cycle, with
  // the frame done that they complete, then the same again in the next cycle
  task automatic test_leave();
    int k = 2;
    logic [31:0] data;
    longint s;
    events_on = 1'b0;
    repeat (4) @(posedge clk);
    wr(sreg(k, 'h60), 32'hF);
    wr(sreg(k, 'h68), 32'h1F);
    wr(sreg(k, 'h64), 32'h1);
    @(negedge clk);
    man_wr = '{valid: 1'b1, stream: STREAM_W'(k), frame: '0, epoch: '0, reason: RSN_EMITTED};
    man_eng[0] = '{valid: 1'b1, stream: STREAM_W'(k), frame: '0, epoch: '0, reason: RSN_ROW_LOST};
    man_eng[1] = '{valid: 1'b1, stream: STREAM_W'(k), frame: '1, epoch: '0, reason: RSN_ROW_LOST};
    man_frame_done[k] = 1'b1;
    @(negedge clk);
    man_eng[0] = '0;
    man_eng[1] = '0;
    man_eng[NUM_ENGINES-1] = '{
        valid: 1'b1, stream: STREAM_W'(k), frame: '1, epoch: '0, reason: RSN_ROW_LOST
    };
    @(negedge clk);
    man_wr = '0;
    man_eng = '0;
    man_frame_done[k] = 1'b0;
    @(negedge clk);
    if (!irq[k]) fail("irq low after frame done");
    rd(sreg(k, 'h80), data);
    s = last_setup;
    for (int i = 1; i < NUM_STATS; i++) begin
      expect_rd(sreg(k, stat_reg(i)), 32'(stat_at(s, k, i)), $sformatf("statistic %0d", i));
    end
    expect_rd(sreg(k, 'h60), 32'h1, "IRQ_STATUS after the leave");
    expect_rd(sreg(k, 'h68), 32'h0, "ERR_STATUS after the leave");
    wr(sreg(k, 'h60), 32'h1);
    wr(sreg(k, 'h64), 32'h0);
  endtask

  task automatic test_halt();
    logic [31:0] data;
    wr(12'h010, 32'h1);
    if (!halt) fail("HALT not driven");
    sched_idle = 1'b1;
    wr_idle = 1'b0;
    match_idle = 1'b1;
    expect_rd(12'h014, 0, "IDLE with the writer busy");
    wr_idle = 1'b1;
    match_idle = 1'b0;
    expect_rd(12'h014, 0, "IDLE with the matcher busy");
    match_idle = 1'b1;
    expect_rd(12'h014, 1, "IDLE");
    sched_idle = 1'b0;
    expect_rd(12'h014, 0, "IDLE with the scheduler busy");
    sched_idle = 1'b1;
    wr(12'h010, 32'h0, 4'h0);
    expect_rd(12'h010, 1, "CTRL kept with no strobe");
    wr(12'h010, 32'h0);
    rd(12'h010, data);
    if (halt || data != 0) fail("HALT clear");
  endtask

  // Reset in the middle of traffic, then an access in the first cycle after reset
  task automatic test_reset_exit();
    logic [31:0] data;
    bit err;
    events_on = 1'b1;
    shadow_write(0, 3, 32'h55, 4'hF);
    repeat (10) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    events_on = 1'b0;
    repeat (3) @(negedge clk);
    if (pready) fail("pready high in reset");
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int i = 0; i < NUM_SHADOW; i++) shadow_val[k][i] = shadow_def[i].reset;
      for (int i = 0; i < NUM_STATS; i++) base[k][i] = cum[k][i];
    end
    // Setup phase in the first cycle after rst_n rises
    rst_n = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = sreg(1, 'h0C);
    pwdata = 32'h7;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    forever begin
      @(posedge clk);
      if (pready) break;
    end
    err = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    if (err) fail("error on the first access after reset");
    shadow_val[1][3] = 32'h7;
    expect_rd(sreg(1, 'h0C), 32'h7, "write in the first cycle after reset");
    expect_rd(sreg(0, 'h0C), 32'h1, "WEIGHT back to its reset value");
    expect_rd(sreg(0, 'hC4), 32'h0, "MATCH_CFG back to its reset value");
    expect_rd(sreg(0, 'hD0), 32'h0, "MATCH_SIZE back to its reset value");
    if (cfg != '0) fail("active banks not cleared by reset");
    rd(sreg(0, 'h80), data);
    if (data != 0) fail("statistics not cleared by reset");
  endtask

  // MATCH_CFG clamping on write, field by field and by byte strobe
  task automatic test_match_clamp();
    int k = 3;
    // A write of byte 3 alone right after reset leaves the other fields at 0
    shadow_write(k, 18, 32'h1100_0000, 4'b1000);
    expect_rd(sreg(k, 'hC4), 32'h1100_0000, "MATCH_CFG ratio only");
    k = 0;
    shadow_write(k, 18, 32'h0000_0000, 4'hF);
    expect_rd(sreg(k, 'hC4), 32'h0001_0150, "MATCH_CFG all zero");
    shadow_write(k, 18, 32'hFFFF_FFFF, 4'hF);
    expect_rd(sreg(k, 'hC4), 32'hFF80_FF73, "MATCH_CFG all ones");
    shadow_write(k, 18, 32'h0081_0040, 4'hF);
    expect_rd(sreg(k, 'hC4), 32'h0080_0150, "MATCH_CFG shift 4, radius 0, visits 129");
    shadow_write(k, 18, 32'h0080_2060, 4'hF);
    expect_rd(sreg(k, 'hC4), 32'h0080_2060, "MATCH_CFG in range");
    shadow_write(k, 18, 32'hA400_0000, 4'b1000);
    expect_rd(sreg(k, 'hC4), 32'hA480_2060, "MATCH_CFG ratio byte");
    shadow_write(k, 18, 32'h0000_0000, 4'b0010);
    expect_rd(sreg(k, 'hC4), 32'hA480_0160, "MATCH_CFG radius byte 0");
    shadow_write(k, 18, 32'h0000_0030, 4'b0001);
    expect_rd(sreg(k, 'hC4), 32'hA480_0150, "MATCH_CFG shift byte 3");
    shadow_write(k, 18, 32'h00FF_0000, 4'b0100);
    expect_rd(sreg(k, 'hC4), 32'hA480_0150, "MATCH_CFG visits 255");
    shadow_write(k, 18, 32'h0000_0000, 4'b0100);
    expect_rd(sreg(k, 'hC4), 32'hA401_0150, "MATCH_CFG visits 0");
    for (int v = 0; v < 256; v += 17) begin
      for (int shift = 0; shift < 8; shift++) begin
        shadow_write(k, 18, {8'(v), 8'(v), 8'(v), 1'b0, 3'(shift), 4'(v)}, 4'hF);
        expect_rd(sreg(k, 'hC4), shadow_val[k][18], "MATCH_CFG sweep");
      end
    end

    // Match ring base and size
    shadow_write(k, 19, 32'h8765_432F, 4'hF);
    shadow_write(k, 20, 32'hFFFF_FF84, 4'hF);
    shadow_write(k, 21, 32'hFFFF_8000, 4'hF);
    expect_rd(sreg(k, 'hC8), 32'h8765_4320, "MATCH_BASE_LO");
    expect_rd(sreg(k, 'hCC), 32'h0000_0084, "MATCH_BASE_HI");
    expect_rd(sreg(k, 'hD0), 32'h0000_8000, "MATCH_SIZE");
    for (int j = 0; j < NUM_STREAMS; j++) begin
      if (cfg[j] != '0) fail("match settings reached an active bank without an arm");
    end
  endtask

  // Match settings go through the shadow set into each bank in turn
  task automatic test_match_arm();
    int k = 0;
    int bank;
    bs_cfg_t first;
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 18; i < NUM_SHADOW; i++) shadow_write(k, i, $urandom, 4'hF);
      shadow_write(k, 0, 32'h1, 4'hF);
      wr(sreg(k, 'h48), 32'h1);
      bank = 1 - int'(out_epoch[k][0]);
      take_arm(k);
      if (cfg[k][bank] != expected_cfg(k)) begin
        fail($sformatf("match settings not in bank %0d after arm %0d", bank, pass));
      end
      if (pass == 0) begin
        first = cfg[k][bank];
      end else if (cfg[k][1-bank] != first) begin
        fail("the bank of the first arm changed with the second");
      end
      if (cfg[k][bank].match_visit_max == '0 || cfg[k][bank].match_visit_max > 8'd128 ||
          cfg[k][bank].match_shift < 3'd5 || cfg[k][bank].match_radius == '0) begin
        fail("match settings out of range in an active bank");
      end
      @(negedge clk);
      out_epoch[k] = in_epoch[k];
    end
  endtask

  // Match ring indices read back, consumer writes go to the writer with their epoch
  task automatic test_match_ring();
    int k = 1;
    int seen;
    @(negedge clk);
    match_prod[k] = 16'h1234;
    match_cons[k] = 16'h0456;
    match_epoch[k] = 2'd2;
    match_fill[k] = 17'h0_8000;
    match_full[k] = 1'b1;
    match_prod[2] = 16'hFFFF;
    expect_rd(sreg(k, 'hD4), 32'h0002_1234, "MATCH_PROD");
    expect_rd(sreg(k, 'hD8), 32'h0002_0456, "MATCH_CONS read");
    expect_rd(sreg(k, 'hDC), 32'h0100_8000, "MATCH_STATUS full");
    @(negedge clk);
    match_fill[k] = 17'h1_0001;
    match_full[k] = 1'b0;
    expect_rd(sreg(k, 'hDC), 32'h0001_0001, "MATCH_STATUS fill");
    expect_rd(sreg(2, 'hD4), 32'h0000_FFFF, "MATCH_PROD of stream 2");

    // The epoch of the write is passed as written, whatever the current match ring epoch,
    // so that the writer can drop a write meant for an old ring. Bytes with a low strobe
    // are taken as zero.
    for (int n = 0; n < 4; n++) begin
      logic [31:0] value;
      logic [3:0] strb;
      logic [31:0] taken;
      value = $urandom | 32'h0003_0101;
      case (n)
        0: strb = 4'hF;
        1: strb = 4'b0011;
        2: strb = 4'b0100;
        default: strb = 4'(urand(0, 15));
      endcase
      taken = value & strobe_mask(strb);
      seen = 0;
      fork
        wr(sreg(k, 'hD8), value, strb);
        begin
          repeat (6) begin
            @(posedge clk);
            if (mring.cons_wr[k]) begin
              seen++;
              if (mring.cons_wr_idx[k] != taken[15:0] ||
                  mring.cons_wr_epoch[k] != taken[17:16]) begin
                fail($sformatf("match consumer write %h epoch %0d, expected %h epoch %0d",
                               mring.cons_wr_idx[k], mring.cons_wr_epoch[k], taken[15:0],
                               taken[17:16]));
              end
            end
            for (int j = 0; j < NUM_STREAMS; j++) begin
              if (j != k && mring.cons_wr[j]) fail("match consumer write on the wrong stream");
            end
            if (cons_wr != '0) fail("match consumer write reached the record ring");
          end
        end
      join
      if (seen != 1) fail($sformatf("match consumer write passed %0d times", seen));
    end
    // The writer ignored the writes here, so the read still shows its index
    expect_rd(sreg(k, 'hD8), 32'h0002_0456, "MATCH_CONS read after the writes");

    // A record ring consumer write does not reach the match ring
    fork
      wr(sreg(k, 'h54), 32'h0001_0009);
      begin
        repeat (6) begin
          @(posedge clk);
          if (mring.cons_wr != '0) fail("record consumer write reached the match ring");
        end
      end
    join
    @(negedge clk);
    match_prod = '0;
    match_cons = '0;
    match_epoch = '0;
    match_fill = '0;
    match_full = '0;
  endtask

  // MATCH_DONE, its W1C against a new event, and the error bits set by match entries
  task automatic test_match_irq();
    int k = 3;
    logic [31:0] data;
    wr(sreg(k, 'h64), 32'hFFFF_FFFF);
    expect_rd(sreg(k, 'h64), 32'hF, "IRQ_ENABLE with MATCH_DONE");
    wr(sreg(k, 'h64), 32'h8);
    @(negedge clk);
    man_match_done[k] = 1'b1;
    @(negedge clk);
    man_match_done[k] = 1'b0;
    @(negedge clk);
    if (!irq[k]) fail("irq low after MATCH_DONE");
    if (irq[2]) fail("MATCH_DONE of stream 3 raised the irq of stream 2");
    expect_rd(sreg(k, 'h60), 32'h8, "MATCH_DONE");
    expect_rd(sreg(2, 'h60), 32'h0, "IRQ_STATUS of stream 2");
    wr(sreg(k, 'h60), 32'h8);
    repeat (2) @(negedge clk);
    if (irq[k]) fail("irq high after clearing MATCH_DONE");
    expect_rd(sreg(k, 'h60), 32'h0, "MATCH_DONE cleared");

    // W1C in the cycle of a new MATCH_DONE keeps the bit
    fork
      wr(sreg(k, 'h60), 32'h8);
      begin
        @(negedge clk);
        @(negedge clk);
        man_match_done[k] = 1'b1;
        @(negedge clk);
        man_match_done[k] = 1'b0;
      end
    join
    expect_rd(sreg(k, 'h60), 32'h8, "MATCH_DONE on the clearing edge kept");
    wr(sreg(k, 'h60), 32'h8);
    expect_rd(sreg(k, 'h60), 32'h0, "MATCH_DONE cleared again");

    // Entry events that are not errors set no error bit
    @(negedge clk);
    for (int i = 0; i < 4; i++) man_match[i][k] = 1'b1;
    @(negedge clk);
    man_match = '0;
    @(negedge clk);
    expect_rd(sreg(k, 'h68), 32'h0, "ERR_STATUS after entry events");
    expect_rd(sreg(k, 'h60), 32'h0, "IRQ_STATUS after entry events");

    // An entry outside the window, then an entry dropped for a bus error
    wr(sreg(k, 'h64), 32'h4);
    @(negedge clk);
    man_match[4][k] = 1'b1;
    @(negedge clk);
    man_match = '0;
    @(negedge clk);
    if (!irq[k]) fail("irq low after an entry outside the window");
    expect_rd(sreg(k, 'h68), 32'h08, "ERR_STATUS window from an entry");
    expect_rd(sreg(k, 'h60), 32'h4, "ERROR from an entry");
    wr(sreg(k, 'h68), 32'h08);
    wr(sreg(k, 'h60), 32'h4);
    @(negedge clk);
    man_match[5][k] = 1'b1;
    @(negedge clk);
    man_match = '0;
    expect_rd(sreg(k, 'h68), 32'h10, "ERR_STATUS bus error from an entry");
    expect_rd(sreg(k, 'h60), 32'h4, "ERROR from an entry bus error");
    for (int j = 0; j < NUM_STREAMS; j++) begin
      if (j != k) expect_rd(sreg(j, 'h68), 32'h0, "ERR_STATUS of another stream");
    end

    // An entry error in the cycle of the W1C that clears the same bit keeps it
    fork
      wr(sreg(k, 'h68), 32'h10);
      begin
        @(negedge clk);
        @(negedge clk);
        man_match[5][k] = 1'b1;
        @(negedge clk);
        man_match = '0;
      end
    join
    expect_rd(sreg(k, 'h68), 32'h10, "bus error bit on the clearing edge kept");
    wr(sreg(k, 'h68), 32'h1F);
    wr(sreg(k, 'h60), 32'hF);
    wr(sreg(k, 'h64), 32'h0);
    rd(sreg(k, 'h60), data);
    if (data != 0) fail("IRQ_STATUS not clear at the end");
  endtask

  // RING_STATUS bit 25 is set by the error response of an entry as by that of a record, and
  // only a change of the output epoch clears it
  task automatic ring_halted(input int k, input bit value, input string what);
    logic [31:0] data;
    rd(sreg(k, 'h58), data);
    checks++;
    if (data[25] !== value) begin
      fail($sformatf("stream %0d RING_STATUS %h %s: halted %0d, expected %0d", k, data, what,
                     data[25], value));
    end
  endtask

  task automatic read_halted(input int k, output bit value);
    logic [31:0] data;
    rd(sreg(k, 'h58), data);
    value = data[25];
  endtask

  task automatic switch_output(input int k);
    wr(sreg(k, 'h48), 32'h1);
    take_arm(k);
    @(negedge clk);
    out_epoch[k] = in_epoch[k];
    repeat (2) @(posedge clk);
  endtask

  task automatic test_bus_halt();
    int k = 1;
    bit others[NUM_STREAMS];
    events_on = 1'b0;
    repeat (4) @(posedge clk);
    switch_output(k);
    wr(sreg(k, 'h68), 32'h1F);
    ring_halted(k, 1'b0, "after the output epoch changed");

    // Window drops of an entry and of a record do not halt
    @(negedge clk);
    man_match[4][k] = 1'b1;
    man_wr = '{valid: 1'b1, stream: STREAM_W'(k), frame: '0, epoch: '0, reason: RSN_WINDOW};
    @(negedge clk);
    man_match = '0;
    man_wr = '0;
    ring_halted(k, 1'b0, "after window drops");

    // Error response to an entry
    for (int j = 0; j < NUM_STREAMS; j++) read_halted(j, others[j]);
    @(negedge clk);
    man_match[5][k] = 1'b1;
    @(negedge clk);
    man_match = '0;
    ring_halted(k, 1'b1, "after an entry's bus error");
    expect_rd(sreg(k, 'h68), 32'h18, "ERR_STATUS after an entry's bus error");
    repeat (20) @(posedge clk);
    ring_halted(k, 1'b1, "20 cycles after an entry's bus error");
    for (int j = 0; j < NUM_STREAMS; j++) begin
      if (j != k) ring_halted(j, others[j], "of another stream");
    end
    switch_output(k);
    ring_halted(k, 1'b0, "after the switch that lifts an entry's halt");

    // Error response to a record
    @(negedge clk);
    man_wr = '{valid: 1'b1, stream: STREAM_W'(k), frame: '0, epoch: '0, reason: RSN_BUS_ERROR};
    @(negedge clk);
    man_wr = '0;
    ring_halted(k, 1'b1, "after a record's bus error");
    switch_output(k);
    ring_halted(k, 1'b0, "after the switch that lifts a record's halt");
    wr(sreg(k, 'h68), 32'h1F);
    wr(sreg(k, 'h60), 32'hF);
  endtask

  // STAT_CLEAR with match entry events in its setup phase (cleared), its access phase
  // (counted) and the cycle after (counted), then the snapshot of the match counters
  task automatic test_match_clear();
    int k = 2;
    longint s;
    logic [31:0] data;
    int expected[NUM_MATCH_EVENTS];
    events_on = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = sreg(k, 'h7C);
    pwdata = 32'h1;
    pstrb = 4'hF;
    s = cycle;
    for (int i = 0; i < NUM_MATCH_EVENTS; i++) man_match[i][k] = 1'b1;
    man_frame_done[k] = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    for (int i = 0; i < NUM_MATCH_EVENTS; i++) begin
      man_match[i][k] = (i % 2 == 0);
      expected[i] = (i % 2 == 0) ? 1 : 0;
    end
    man_frame_done[k] = 1'b1;
    @(posedge clk);
    if (!pready) fail("STAT_CLEAR access waited");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    for (int i = 0; i < NUM_MATCH_EVENTS; i++) begin
      man_match[i][k] = (i < 2);
      if (i < 2) expected[i]++;
    end
    man_frame_done[k] = 1'b0;
    @(negedge clk);
    man_match = '0;
    for (int i = 0; i < NUM_STATS; i++) base[k][i] = cum_hist[int'(s % HIST)][k][i];

    repeat (3) @(negedge clk);
    rd(sreg(k, 'h80), data);
    if (data != 0) fail("STAT_CANDIDATES after the clear");
    for (int i = 0; i < NUM_MATCH_EVENTS; i++) begin
      expect_rd(sreg(k, stat_reg(NUM_BASE_STATS + i)), 32'(expected[i]),
                $sformatf("match statistic %0d after the clear", i));
      if (stat_at(last_setup, k, NUM_BASE_STATS + i) != expected[i]) begin
        fail("reference of the match statistics after the clear");
      end
    end
    expect_rd(sreg(k, 'hC0), 32'h1, "STAT_FRAMES after the clear");

    // New events are not in the snapshot until the next read of STAT_CANDIDATES
    @(negedge clk);
    for (int i = 0; i < NUM_MATCH_EVENTS; i++) man_match[i][k] = 1'b1;
    @(negedge clk);
    man_match = '0;
    repeat (3) @(negedge clk);
    expect_rd(sreg(k, stat_reg(NUM_BASE_STATS)), 32'(expected[0]), "snapshot held");
    rd(sreg(k, 'h80), data);
    for (int i = 0; i < NUM_MATCH_EVENTS; i++) begin
      expect_rd(sreg(k, stat_reg(NUM_BASE_STATS + i)), 32'(expected[i] + 1),
                $sformatf("match statistic %0d after the next snapshot", i));
    end
    wr(sreg(k, 'h60), 32'hF);
    wr(sreg(k, 'h68), 32'h1F);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // +group=match runs the match register tests alone, after the reset and decode checks,
    // and +group=strobe the strobe checks alone
    if (!$value$plusargs("group=%s", group)) group = "all";
    void'($urandom(seed));
    cycle = 0;
    checks = 0;
    events_on = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    epoch_switch = '0;
    in_epoch = '0;
    out_epoch = '0;
    sched_idle = 1'b0;
    wr_idle = 1'b0;
    match_idle = 1'b0;
    match_prod = '0;
    match_cons = '0;
    match_epoch = '0;
    match_fill = '0;
    match_full = '0;
    man_match = '0;
    man_match_done = '0;
    prod_idx = '0;
    cons_idx = '0;
    ring_epoch = '0;
    threshold = '0;
    ring_thresh = '0;
    man_wr = '0;
    man_eng = '0;
    man_overrun = '0;
    man_frame_done = '0;
    man_out_error = '0;
    define_shadow();
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int i = 0; i < NUM_SHADOW; i++) shadow_val[k][i] = shadow_def[i].reset;
      for (int i = 0; i < NUM_STATS; i++) begin
        cum[k][i]  = 0;
        base[k][i] = 0;
      end
    end
    for (int e = 0; e < NUM_ENGINES; e++) busy_cum[e] = 0;
    repeat (3) @(negedge clk);
    if (pready) fail("pready high in reset");
    rst_n = 1'b1;

    $display("cycle %0d: reset_values", cycle);
    test_reset_values();
    $display("cycle %0d: decode_errors", cycle);
    test_decode_errors();
    if (group == "all" || group == "strobe") begin
      $display("cycle %0d: rw_strobes", cycle);
      test_rw_strobes();
    end
    if (group == "strobe") begin
      $display("register checks %0d, cycles %0d", checks, cycle);
      $display("TEST PASSED");
      $finish;
    end
    $display("cycle %0d: match_clamp", cycle);
    test_match_clamp();
    if (group == "all") begin
      $display("cycle %0d: shadow", cycle);
      test_shadow();
      $display("cycle %0d: arm", cycle);
      test_arm();
    end
    $display("cycle %0d: match_arm", cycle);
    test_match_arm();
    if (group == "all") begin
      $display("cycle %0d: ring", cycle);
      test_ring();
    end
    $display("cycle %0d: match_ring", cycle);
    test_match_ring();
    if (group == "all") begin
      $display("cycle %0d: irq", cycle);
      test_irq();
    end
    $display("cycle %0d: match_irq", cycle);
    test_match_irq();
    $display("cycle %0d: bus_halt", cycle);
    test_bus_halt();
    $display("cycle %0d: stats", cycle);
    test_stats();
    $display("cycle %0d: match_clear", cycle);
    test_match_clear();
    if (group == "all") begin
      $display("cycle %0d: leave", cycle);
      test_leave();
    end
    $display("cycle %0d: halt", cycle);
    test_halt();
    $display("cycle %0d: reset_exit", cycle);
    test_reset_exit();

    $display("register checks %0d, cycles %0d", checks, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
