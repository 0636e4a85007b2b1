// Testbench constants, build description, report helpers

typedef struct {
  int num_streams;
  int num_engines;
  int max_width;
  int max_height;
  bit orient_en;
  bit octave2_en;
  int det_lanes;
  int queue_depth;
  int match_pts;
} bs_tb_build_t;

// Global registers
localparam int REG_ID = 'h000;
localparam int REG_VERSION = 'h004;
localparam int REG_PARAM0 = 'h008;
localparam int REG_PARAM1 = 'h00C;
localparam int REG_CTRL = 'h010;
localparam int REG_STATUS = 'h014;
localparam int REG_CYCLES = 'h018;
localparam int REG_PARAM2 = 'h01C;
localparam int REG_ENG_BUSY = 'h020;

localparam logic [31:0] ID_VALUE = 32'h4253_5246;
localparam logic [31:0] VERSION_VALUE = 32'h0001_0001;

// Stream registers, offset from 0x100 * (k + 1)
localparam int SREG_CFG = 'h00;
localparam int SREG_SIZE = 'h04;
localparam int SREG_LINE_PERIOD = 'h08;
localparam int SREG_WEIGHT = 'h0C;
localparam int SREG_PTS = 'h10;
localparam int SREG_GRID = 'h14;
localparam int SREG_TH_INIT = 'h18;
localparam int SREG_TH_MIN = 'h1C;
localparam int SREG_TH_MAX = 'h20;
localparam int SREG_TH_GAIN = 'h24;
localparam int SREG_RING_BASE_LO = 'h28;
localparam int SREG_RING_BASE_HI = 'h2C;
localparam int SREG_RING_SIZE = 'h30;
localparam int SREG_RING_THRESH = 'h34;
localparam int SREG_WIN_BASE_LO = 'h38;
localparam int SREG_WIN_BASE_HI = 'h3C;
localparam int SREG_WIN_LIMIT_LO = 'h40;
localparam int SREG_WIN_LIMIT_HI = 'h44;
localparam int SREG_ARM = 'h48;
localparam int SREG_EPOCH = 'h4C;
localparam int SREG_RING_PROD = 'h50;
localparam int SREG_RING_CONS = 'h54;
localparam int SREG_RING_STATUS = 'h58;
localparam int SREG_RING_FINAL = 'h5C;
localparam int SREG_IRQ_STATUS = 'h60;
localparam int SREG_IRQ_ENABLE = 'h64;
localparam int SREG_ERR_STATUS = 'h68;
localparam int SREG_THRESHOLD = 'h6C;
localparam int SREG_STAT_CLEAR = 'h7C;
localparam int SREG_STAT_CANDIDATES = 'h80;
localparam int SREG_STAT_LAST = 'hC0;
localparam int SREG_MATCH_CFG = 'hC4;
localparam int SREG_MATCH_BASE_LO = 'hC8;
localparam int SREG_MATCH_BASE_HI = 'hCC;
localparam int SREG_MATCH_SIZE = 'hD0;
localparam int SREG_MATCH_PROD = 'hD4;
localparam int SREG_MATCH_CONS = 'hD8;
localparam int SREG_MATCH_STATUS = 'hDC;
localparam int SREG_STAT_MATCH_FIRST = 'hE4;
localparam int NUM_MATCH_STATS = 6;

// Interrupt and error bits
localparam int IRQ_FRAME_DONE = 0;
localparam int IRQ_RING_THRESH = 1;
localparam int IRQ_ERROR = 2;
localparam int IRQ_MATCH_DONE = 3;
localparam int ERR_INGRESS = 0;
localparam int ERR_TIMING = 1;
localparam int ERR_OVERRUN = 2;
localparam int ERR_WINDOW = 3;
localparam int ERR_BUS = 4;

// Drop reasons in statistics order
localparam int DROP_DEADLINE = 0;
localparam int DROP_RING_FULL = 1;
localparam int DROP_ROW_LOST = 2;
localparam int DROP_STALE = 3;
localparam int DROP_WINDOW = 4;
localparam int DROP_BUS_ERROR = 5;
localparam int NUM_DROPS = 6;

// Admission decisions replayed by bs_tb_adm_monitor
typedef enum int {
  ADM_NONE,
  ADM_ADMITTED,
  ADM_CELL,
  ADM_FRAME,
  ADM_QUEUE
} bs_tb_decision_e;

// Stage 1 entry to the decision, and to the events, in cycles
localparam int ADM_DECIDE_CYCLES = 5;
localparam int ADM_EVENT_CYCLES = 6;
localparam int ADM_STALL_CYCLES = 10;

localparam int REC_BYTES = 144;
localparam int REC_BEATS = 9;

function automatic int stream_reg(int stream, int offset);
  return 'h100 * (stream + 1) + offset;
endfunction

// Error count and reporting shared by every component
class bs_tb_log;
  static int errors = 0;
  static int max_errors = 30;
  static int verbose = 0;

  static function void info(string msg);
    $display("[%0t] %s", $time, msg);
  endfunction

  static function void debug(string msg);
    if (verbose > 0) $display("[%0t] %s", $time, msg);
  endfunction

  static function void error(string msg);
    errors++;
    $display("[%0t] ERROR %s", $time, msg);
    if (errors >= max_errors) begin
      $display("TEST FAILED: %0d errors, stopping", errors);
      $fatal(1, "too many errors");
    end
  endfunction

  static function void fatal(string msg);
    errors++;
    $display("[%0t] ERROR %s", $time, msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, msg);
  endfunction

  static function void check(bit cond, string msg);
    if (!cond) error(msg);
  endfunction
endclass

// One snapshot of the statistics of a stream
class bs_tb_stats;
  int unsigned candidates;
  int unsigned admitted;
  int unsigned rej_cell;
  int unsigned rej_frame;
  int unsigned rej_queue;
  int unsigned emitted;
  int unsigned drop[NUM_DROPS];
  int unsigned ring_full;
  int unsigned ingress_err;
  int unsigned timing_err;
  int unsigned overrun_err;
  int unsigned frames;
  // Match entries written, written with a match, records not stored, entries dropped
  // because the match ring was full, by the window and by a bus error
  int unsigned match_entries;
  int unsigned match_found;
  int unsigned match_not_stored;
  int unsigned match_drop_full;
  int unsigned match_drop_window;
  int unsigned match_drop_bus;

  function void add(bs_tb_stats other);
    candidates += other.candidates;
    admitted += other.admitted;
    rej_cell += other.rej_cell;
    rej_frame += other.rej_frame;
    rej_queue += other.rej_queue;
    emitted += other.emitted;
    foreach (drop[i]) drop[i] += other.drop[i];
    ring_full += other.ring_full;
    ingress_err += other.ingress_err;
    timing_err += other.timing_err;
    overrun_err += other.overrun_err;
    frames += other.frames;
    match_entries += other.match_entries;
    match_found += other.match_found;
    match_not_stored += other.match_not_stored;
    match_drop_full += other.match_drop_full;
    match_drop_window += other.match_drop_window;
    match_drop_bus += other.match_drop_bus;
  endfunction

  function int unsigned match_dropped();
    return match_drop_full + match_drop_window + match_drop_bus;
  endfunction

  function int unsigned dropped();
    int unsigned total = 0;
    foreach (drop[i]) total += drop[i];
    return total;
  endfunction

  function int unsigned rejected();
    return rej_cell + rej_frame + rej_queue;
  endfunction

  // Admitted points not yet emitted or dropped
  function longint in_flight();
    return longint'(admitted) - longint'(emitted) - longint'(dropped());
  endfunction

  function string sprint();
    return $sformatf(
        "cand %0d adm %0d rej %0d/%0d/%0d emit %0d drop dl %0d rf %0d rl %0d st %0d win %0d bus %0d ringfull %0d err %0d/%0d/%0d frames %0d",
        candidates,
        admitted,
        rej_cell,
        rej_frame,
        rej_queue,
        emitted,
        drop[0],
        drop[1],
        drop[2],
        drop[3],
        drop[4],
        drop[5],
        ring_full,
        ingress_err,
        timing_err,
        overrun_err,
        frames
    );
  endfunction
endclass
