// Register map of Balasore-SURF: offsets, identity values and statistics order.
package bs_regs_pkg;

  localparam logic [31:0] BS_ID = 32'h4253_5246;
  localparam logic [31:0] BS_VERSION = 32'h0001_0001;

  // Global registers, byte offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_PARAM0 = 12'h008;
  localparam logic [11:0] REG_PARAM1 = 12'h00C;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_CYCLES = 12'h018;
  localparam logic [11:0] REG_PARAM2 = 12'h01C;
  localparam logic [11:0] REG_ENG_BUSY = 12'h020;

  // Stream registers, byte offsets inside the block of stream k at 0x100 * (k + 1)
  localparam logic [7:0] SREG_CFG = 8'h00;
  localparam logic [7:0] SREG_SIZE = 8'h04;
  localparam logic [7:0] SREG_LINE_PERIOD = 8'h08;
  localparam logic [7:0] SREG_WEIGHT = 8'h0C;
  localparam logic [7:0] SREG_PTS = 8'h10;
  localparam logic [7:0] SREG_GRID = 8'h14;
  localparam logic [7:0] SREG_TH_INIT = 8'h18;
  localparam logic [7:0] SREG_TH_MIN = 8'h1C;
  localparam logic [7:0] SREG_TH_MAX = 8'h20;
  localparam logic [7:0] SREG_TH_GAIN = 8'h24;
  localparam logic [7:0] SREG_RING_BASE_LO = 8'h28;
  localparam logic [7:0] SREG_RING_BASE_HI = 8'h2C;
  localparam logic [7:0] SREG_RING_SIZE = 8'h30;
  localparam logic [7:0] SREG_RING_THRESH = 8'h34;
  localparam logic [7:0] SREG_WIN_BASE_LO = 8'h38;
  localparam logic [7:0] SREG_WIN_BASE_HI = 8'h3C;
  localparam logic [7:0] SREG_WIN_LIMIT_LO = 8'h40;
  localparam logic [7:0] SREG_WIN_LIMIT_HI = 8'h44;
  localparam logic [7:0] SREG_ARM = 8'h48;
  localparam logic [7:0] SREG_EPOCH = 8'h4C;
  localparam logic [7:0] SREG_RING_PROD = 8'h50;
  localparam logic [7:0] SREG_RING_CONS = 8'h54;
  localparam logic [7:0] SREG_RING_STATUS = 8'h58;
  localparam logic [7:0] SREG_RING_FINAL = 8'h5C;
  localparam logic [7:0] SREG_IRQ_STATUS = 8'h60;
  localparam logic [7:0] SREG_IRQ_ENABLE = 8'h64;
  localparam logic [7:0] SREG_ERR_STATUS = 8'h68;
  localparam logic [7:0] SREG_THRESHOLD = 8'h6C;
  localparam logic [7:0] SREG_STAT_CLEAR = 8'h7C;
  localparam logic [7:0] SREG_STAT_FIRST = 8'h80;
  localparam logic [7:0] SREG_MATCH_CFG = 8'hC4;
  localparam logic [7:0] SREG_MATCH_BASE_LO = 8'hC8;
  localparam logic [7:0] SREG_MATCH_BASE_HI = 8'hCC;
  localparam logic [7:0] SREG_MATCH_SIZE = 8'hD0;
  localparam logic [7:0] SREG_MATCH_PROD = 8'hD4;
  localparam logic [7:0] SREG_MATCH_CONS = 8'hD8;
  localparam logic [7:0] SREG_MATCH_STATUS = 8'hDC;
  localparam logic [7:0] SREG_MATCH_STAT_FIRST = 8'hE4;

  // Interrupt and error bits
  localparam int IRQ_FRAME_DONE = 0;
  localparam int IRQ_RING_THRESH = 1;
  localparam int IRQ_ERROR = 2;
  localparam int IRQ_MATCH_DONE = 3;
  localparam int IRQ_W = 4;

  localparam int ERR_INGRESS = 0;
  localparam int ERR_TIMING = 1;
  localparam int ERR_OVERRUN = 2;
  localparam int ERR_WINDOW = 3;
  localparam int ERR_BUS = 4;
  localparam int ERR_W = 5;

  // Statistics, in register order from SREG_STAT_FIRST, then from SREG_MATCH_STAT_FIRST
  localparam int STAT_W = 32;
  localparam int STAT_CANDIDATES = 0;
  localparam int STAT_ADMITTED = 1;
  localparam int STAT_REJ_CELL = 2;
  localparam int STAT_REJ_FRAME = 3;
  localparam int STAT_REJ_QUEUE = 4;
  localparam int STAT_EMITTED = 5;
  localparam int STAT_DROP_DEADLINE = 6;
  localparam int STAT_DROP_RING_FULL = 7;
  localparam int STAT_DROP_ROW_LOST = 8;
  localparam int STAT_DROP_STALE = 9;
  localparam int STAT_DROP_WINDOW = 10;
  localparam int STAT_DROP_BUS_ERROR = 11;
  localparam int STAT_RING_FULL = 12;
  localparam int STAT_INGRESS_ERR = 13;
  localparam int STAT_TIMING_ERR = 14;
  localparam int STAT_OVERRUN_ERR = 15;
  localparam int STAT_FRAMES = 16;
  localparam int STAT_MATCH_ENTRIES = 17;
  localparam int STAT_MATCH_FOUND = 18;
  localparam int STAT_MATCH_NOT_STORED = 19;
  localparam int STAT_MATCH_DROP_FULL = 20;
  localparam int STAT_MATCH_DROP_WINDOW = 21;
  localparam int STAT_MATCH_DROP_BUS = 22;
  localparam int NUM_STATS = 23;

  // Register offset of statistic i
  function automatic logic [7:0] stat_offset(input int i);
    if (i < STAT_MATCH_ENTRIES) begin
      return SREG_STAT_FIRST + 8'(4 * i);
    end
    return SREG_MATCH_STAT_FIRST + 8'(4 * (i - STAT_MATCH_ENTRIES));
  endfunction

endpackage
