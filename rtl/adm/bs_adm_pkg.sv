// Admission queue entry and timing constants.
package bs_adm_pkg;
  import bs_pkg::*;

  // Frame-relative row, -1 .. nrows
  localparam int ROW_W = POS_W + 1;

  // Cycles after a new epoch's start token during which nothing enters the pipeline
  localparam int ADM_DERIVE_CYCLES = 10;

  // Holding queue entries, one for each of those cycles
  localparam int ADM_HOLD_DEPTH = ADM_DERIVE_CYCLES;

  // Cycles from a pop to the next head when every scale refills at once
  localparam int ADM_HEAD_REFILL_MAX = 7;

  typedef struct packed {
    logic [EPOCH_W-1:0]     epoch;
    logic [FTAG_W-1:0]      frame;
    logic [FRAME_NUM_W-1:0] frame_num;
    logic [COORD_W-1:0]     x;
    logic [COORD_W-1:0]     y;
    logic [SIGMA_W-1:0]     sigma;
    logic [RESP_W-1:0]      response;
    logic                   lap_sign;
    logic [ROW_W-1:0]       ori_top;
    logic [ROW_W-1:0]       ori_bot;
    logic [ROW_W-1:0]       desc_top;
    logic [ROW_W-1:0]       desc_bot;
  } adm_entry_t;

endpackage
