// Filter sizes, normalization constants and row geometry of the detector.
package bs_det_pkg;
  import bs_pkg::*;

  localparam int MAPS = 6;
  localparam int LB_SLOTS = 57;
  localparam int LB_SLOT_W = 6;

  // Filter window: rows y-26 .. y+25 of the largest filter
  localparam int WIN_ROWS = 52;
  localparam int WIN_ABOVE = 26;

  // Rows emitted per frame: ROW_FIRST .. T-1-ROW_BOTTOM
  localparam int ROW_FIRST = 10;
  localparam int ROW_BOTTOM = 10;

  // Scheduling: issue cycles per row beyond the beats, and read latency margin
  localparam int ROW_GAP = 3;
  localparam int SCHED_MARGIN = 8;

  function automatic int filter_size(input int map);
    case (map)
      0: return 9;
      1: return 15;
      2: return 21;
      3: return 27;
      4: return 39;
      default: return 51;
    endcase
  endfunction

  function automatic int filter_radius(input int map);
    return (filter_size(map) - 1) / 2;
  endfunction

  // Normalization N = (D * M + 2**(S-1)) >>> S with M = round(2**(S+8) / L**2)
  function automatic int norm_mult(input int size);
    case (size)
      9: return 25891;
      15: return 18641;
      21: return 19022;
      27: return 23014;
      39: return 22061;
      default: return 25801;
    endcase
  endfunction

  function automatic int norm_shift(input int size);
    case (size)
      9: return 13;
      15: return 14;
      21: return 15;
      27: return 16;
      39: return 17;
      default: return 18;
    endcase
  endfunction

  // Window rows that some filter reads: the lobe edges of every box
  function automatic bit row_used(input int row);
    for (int m = 0; m < MAPS; m++) begin
      int r;
      int ll;
      int h;
      r  = filter_radius(m);
      ll = filter_size(m) / 3;
      h  = (ll - 1) / 2;
      if (row == WIN_ABOVE + r || row == WIN_ABOVE - r - 1 || row == WIN_ABOVE + h
          || row == WIN_ABOVE - h - 1 || row == WIN_ABOVE + ll - 1 || row == WIN_ABOVE - ll
          || row == WIN_ABOVE - 1 || row == WIN_ABOVE - ll - 1 || row == WIN_ABOVE + ll
          || row == WIN_ABOVE) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Beats that fill the window before the first output column
  function automatic int fill_beats(input int lanes);
    return WIN_ABOVE / lanes;
  endfunction

  // One issued beat or token, as it travels beside the data
  typedef struct packed {
    logic                 valid;
    logic                 tok_valid;
    logic [STREAM_W-1:0]  stream;
    logic [POS_W-1:0]     y;
    logic [POS_W:0]       beat;
    logic                 first;
    logic                 last;
    logic                 half;
    logic                 word_ok;
    logic [LB_SLOT_W-1:0] base;
    logic [POS_W-1:0]     width;
    logic [POS_W-1:0]     rows;
    bs_tok_t              tok;
  } bs_det_beat_t;

endpackage
