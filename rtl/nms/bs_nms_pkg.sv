// Entry formats and sizes of the suppression stage.
package bs_nms_pkg;
  import bs_pkg::*;

  localparam int CELL_W = RESP_W + 2;
  localparam int G_W = RESP_W + 1;
  localparam int A_W = RESP_W + 2;

  // Found maximum or frame token, as queued ahead of the sub-pixel solve
  typedef struct packed {
    logic                valid;
    logic                is_tok;
    logic [STREAM_W-1:0] stream;
    logic [SCALE_W-1:0]  scale;
    logic [POS_W-1:0]    x;
    logic [POS_W-1:0]    y;
    logic [RESP_W-1:0]   c;
    logic                lap;
    logic [2:0][G_W-1:0] g;
    logic [2:0][A_W-1:0] a;
    logic [2:0][A_W-1:0] b;
    bs_tok_t             tok;
  } bs_nms_ent_t;

  // Entry fields that bs_nms reads after the sub-pixel solve
  typedef struct packed {
    logic                is_tok;
    logic [STREAM_W-1:0] stream;
    logic [SCALE_W-1:0]  scale;
    logic [RESP_W-1:0]   c;
    logic                lap;
    bs_tok_t             tok;
  } bs_nms_meta_t;

  // Neighbourhood of one centre: [scale][row][column] around the centre
  typedef logic [2:0][2:0][2:0][RESP_W-1:0] bs_nms_cube_t;
  typedef logic [2:0][2:0][2:0] bs_nms_cube_ok_t;

  // Derivative terms of a neighbourhood, axes x, y, s
  function automatic bs_nms_ent_t derive(input bs_nms_cube_t v);
    bs_nms_ent_t e;
    logic signed [A_W-1:0] cc;
    e = '0;
    cc = A_W'($signed(v[1][1][1]));
    e.g[0] = G_W'($signed(v[1][1][2])) - G_W'($signed(v[1][1][0]));
    e.g[1] = G_W'($signed(v[1][2][1])) - G_W'($signed(v[1][0][1]));
    e.g[2] = G_W'($signed(v[2][1][1])) - G_W'($signed(v[0][1][1]));
    e.a[0] = A_W'($signed(v[1][1][2])) + A_W'($signed(v[1][1][0])) - (cc <<< 1);
    e.a[1] = A_W'($signed(v[1][2][1])) + A_W'($signed(v[1][0][1])) - (cc <<< 1);
    e.a[2] = A_W'($signed(v[2][1][1])) + A_W'($signed(v[0][1][1])) - (cc <<< 1);
    e.b[0] = A_W'($signed(v[1][2][2])) - A_W'($signed(v[1][2][0])) - A_W'($signed(v[1][0][2])) +
        A_W'($signed(v[1][0][0]));
    e.b[1] = A_W'($signed(v[2][1][2])) - A_W'($signed(v[2][1][0])) - A_W'($signed(v[0][1][2])) +
        A_W'($signed(v[0][1][0]));
    e.b[2] = A_W'($signed(v[2][2][1])) - A_W'($signed(v[2][0][1])) - A_W'($signed(v[0][2][1])) +
        A_W'($signed(v[0][0][1]));
    return e;
  endfunction

  // Strict 3x3x3 maximum with every response valid and a positive centre
  function automatic logic is_peak(input bs_nms_cube_t v, input bs_nms_cube_ok_t ok);
    logic peak;
    peak = (&ok) && ($signed(v[1][1][1]) > 0);
    for (int s = 0; s < 3; s++) begin
      for (int r = 0; r < 3; r++) begin
        for (int c = 0; c < 3; c++) begin
          if (!(s == 1 && r == 1 && c == 1)) begin
            peak = peak && ($signed(v[1][1][1]) > $signed(v[s][r][c]));
          end
        end
      end
    end
    return peak;
  endfunction

endpackage
