// Response rows and maxima search of the suppression stage. Every stream keeps its two
// previous rows of maps 0 to 3 and its two previous even rows of maps 1, 3, 4 and 5 in
// RAM, tagged with their row numbers. The RAMs are packed densely, stream after stream,
// and a beat's address is formed in a register stage at the input. A beat reads the older
// rows at its own columns, overwrites the oldest, and the last two columns are kept in
// flops to close the 3x3 window. Each beat yields at most one octave 1 and one octave 2
// entry.
module bs_nms_rows
  import bs_pkg::*;
  import bs_nms_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int MAX_WIDTH   = 1280,
    parameter bit OCTAVE2_EN  = 1'b1,
    parameter int DET_LANES   = 2
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          hold,
           bs_resp_if.dst resp,
    output bs_nms_ent_t   ent1,
    output bs_nms_ent_t   ent2
);

  localparam int O1_MAPS = 4;
  localparam int SID_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int O1_BEATS = (MAX_WIDTH + DET_LANES - 1) / DET_LANES;
  localparam int O2_BEATS = (MAX_WIDTH + 1) / 2;
  localparam int O1_DEPTH = NUM_STREAMS * O1_BEATS;
  localparam int O2_DEPTH = NUM_STREAMS * O2_BEATS;
  localparam int O1_AW = (O1_DEPTH > 1) ? $clog2(O1_DEPTH) : 1;
  localparam int O2_AW = (O2_DEPTH > 1) ? $clog2(O2_DEPTH) : 1;
  localparam int O1_W = DET_LANES * O1_MAPS * CELL_W;
  localparam int O2_W = O1_MAPS * CELL_W;
  localparam int COLS = DET_LANES + 2;

  // Octave 2 uses maps 1, 3, 4 and 5
  function automatic int o2_map(input int i);
    case (i)
      0: return 1;
      1: return 3;
      2: return 4;
      default: return 5;
    endcase
  endfunction

  typedef logic [O1_MAPS-1:0][CELL_W-1:0] col_t;

  typedef struct packed {
    logic                valid;
    logic                tok_valid;
    logic [STREAM_W-1:0] stream;
    logic [POS_W-1:0]    x;
    logic [POS_W-1:0]    y;
    logic                rows1_ok;
    logic                rows2_ok;
    logic                even;
    bs_tok_t             tok;
  } beat_t;

  // Cell of a response: {lap, ok, resp}
  function automatic logic [CELL_W-1:0] pack_cell(input int lane, input int map);
    return {resp.lap[lane][map], resp.ok[lane][map], resp.resp[lane][map]};
  endfunction

  // Input stage
  typedef struct packed {
    logic                valid;
    logic [STREAM_W-1:0] stream;
    logic [POS_W-1:0]    x;
    logic [POS_W-1:0]    y;
    logic                tok_valid;
    logic [STREAM_W-1:0] tok_stream;
    bs_tok_t             tok;
  } in_t;

  in_t              in_q;
  logic [O1_AW-1:0] o1_addr;
  logic [O1_AW-1:0] o1_beat;
  logic [ O1_W-1:0] o1_wdata;
  logic [ O2_W-1:0] o2_wdata;
  logic [ O1_W-1:0] o1_cells;
  logic [ O2_W-1:0] o2_cells;

  always_comb begin
    for (int j = 0; j < DET_LANES; j++) begin
      for (int m = 0; m < O1_MAPS; m++) begin
        o1_cells[(j*O1_MAPS+m)*CELL_W+:CELL_W] = pack_cell(j, m);
      end
    end
    for (int m = 0; m < O1_MAPS; m++) begin
      o2_cells[m*CELL_W+:CELL_W] = pack_cell(0, o2_map(m));
    end
  end

  assign o1_beat = (DET_LANES == 2) ? O1_AW'(resp.x[POS_W-1:1]) : O1_AW'(resp.x);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_q.valid <= 1'b0;
      in_q.tok_valid <= 1'b0;
    end else begin
      in_q.valid <= resp.valid;
      in_q.tok_valid <= resp.tok_valid;
    end
    in_q.stream <= resp.stream;
    in_q.x <= resp.x;
    in_q.y <= resp.y;
    in_q.tok_stream <= resp.tok_stream;
    in_q.tok <= resp.tok;
    // Dense address, stream times a constant plus the beat, a few shifted adds
    o1_addr <= O1_AW'(SID_W'(resp.stream)) * O1_AW'(O1_BEATS) + o1_beat;
    o1_wdata <= o1_cells;
    o2_wdata <= o2_cells;
  end

  // Row tags
  logic [NUM_STREAMS-1:0][1:0]            tag1_valid;
  logic [NUM_STREAMS-1:0][1:0][POS_W-1:0] tag1;
  logic [NUM_STREAMS-1:0][1:0]            tag2_valid;
  logic [NUM_STREAMS-1:0][1:0][POS_W-1:0] tag2;
  logic                                   row_start;
  logic [      SID_W-1:0]                 sid;
  logic                                   slot1;
  logic                                   slot2;
  logic                                   rows1_ok_now;
  logic                                   rows2_ok_now;
  logic                                   rows1_ok;
  logic                                   rows2_ok;
  logic                                   even_row;
  logic                                   even_col;

  assign sid = SID_W'(in_q.stream);
  assign row_start = in_q.valid && (in_q.x == '0);
  assign slot1 = in_q.y[0];
  assign slot2 = in_q.y[1];
  assign even_row = !in_q.y[0];
  assign even_col = (DET_LANES == 2) || !in_q.x[0];
  assign rows1_ok_now = tag1_valid[sid][!slot1] && (tag1[sid][!slot1] == in_q.y - 1'b1)
      && tag1_valid[sid][slot1] && (tag1[sid][slot1] == in_q.y - POS_W'(2));
  assign rows2_ok_now = OCTAVE2_EN && even_row && tag2_valid[sid][!slot2]
      && (tag2[sid][!slot2] == in_q.y - POS_W'(2)) && tag2_valid[sid][slot2]
      && (tag2[sid][slot2] == in_q.y - POS_W'(4));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag1_valid <= '0;
      tag2_valid <= '0;
      rows1_ok   <= 1'b0;
      rows2_ok   <= 1'b0;
    end else begin
      if (in_q.tok_valid && !in_q.tok.eof) begin
        tag1_valid[SID_W'(in_q.tok_stream)] <= '0;
        tag2_valid[SID_W'(in_q.tok_stream)] <= '0;
      end
      if (row_start) begin
        rows1_ok <= rows1_ok_now;
        rows2_ok <= rows2_ok_now;
        tag1_valid[sid][slot1] <= 1'b1;
        tag1[sid][slot1] <= in_q.y;
        if (even_row) begin
          tag2_valid[sid][slot2] <= 1'b1;
          tag2[sid][slot2] <= in_q.y;
        end
      end
    end
  end

  // Octave 1 rows
  logic [1:0][O1_W-1:0] o1_rdata;

  for (genvar s = 0; s < 2; s++) begin : g_o1
    bs_ram_1r1w #(
        .DEPTH (O1_DEPTH),
        .WIDTH (O1_W),
        .RD_LAT(2)
    ) u_ram (
        .clk    (clk),
        .wr_en  (in_q.valid && (slot1 == 1'(s))),
        .wr_addr(o1_addr),
        .wr_data(o1_wdata),
        .rd_en  (in_q.valid),
        .rd_addr(o1_addr),
        .rd_data(o1_rdata[s])
    );
  end

  // Octave 2 rows
  logic [1:0][O2_W-1:0] o2_rdata;
  logic                 o2_beat;

  assign o2_beat = OCTAVE2_EN && in_q.valid && even_row && even_col;

  if (OCTAVE2_EN) begin : g_o2
    logic [O2_AW-1:0] o2_addr;

    // Dense address of the even column, registered with the input stage
    always_ff @(posedge clk) begin
      o2_addr <= O2_AW'(SID_W'(resp.stream)) * O2_AW'(O2_BEATS) + O2_AW'(resp.x[POS_W-1:1]);
    end

    for (genvar s = 0; s < 2; s++) begin : g_slot
      bs_ram_1r1w #(
          .DEPTH (O2_DEPTH),
          .WIDTH (O2_W),
          .RD_LAT(2)
      ) u_ram (
          .clk    (clk),
          .wr_en  (o2_beat && (slot2 == 1'(s))),
          .wr_addr(o2_addr),
          .wr_data(o2_wdata),
          .rd_en  (o2_beat),
          .rd_addr(o2_addr),
          .rd_data(o2_rdata[s])
      );
    end
  end else begin : g_no_o2
    assign o2_rdata = '0;
  end

  // Beat and current row, delayed to meet the RAM data
  beat_t                 beat0;
  beat_t                 beat1;
  beat_t                 beat2;
  logic  [1:0][O1_W-1:0] cur_pipe;
  logic  [1:0][O2_W-1:0] cur2_pipe;
  logic  [1:0]           slot1_pipe;
  logic  [1:0]           slot2_pipe;

  always_comb begin
    beat0.valid = in_q.valid;
    beat0.tok_valid = in_q.tok_valid;
    beat0.stream = in_q.valid ? in_q.stream : in_q.tok_stream;
    beat0.x = in_q.x;
    beat0.y = in_q.y;
    beat0.rows1_ok = row_start ? rows1_ok_now : rows1_ok;
    beat0.rows2_ok = row_start ? rows2_ok_now : rows2_ok;
    beat0.even = o2_beat;
    beat0.tok = in_q.tok;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat1 <= '0;
      beat2 <= '0;
    end else begin
      beat1 <= beat0;
      beat2 <= beat1;
    end
    cur_pipe[0]   <= o1_wdata;
    cur_pipe[1]   <= cur_pipe[0];
    cur2_pipe[0]  <= o2_wdata;
    cur2_pipe[1]  <= cur2_pipe[0];
    slot1_pipe[0] <= slot1;
    slot1_pipe[1] <= slot1_pipe[0];
    slot2_pipe[0] <= slot2;
    slot2_pipe[1] <= slot2_pipe[0];
  end

  // Octave 1 window: columns x-2 .. x+LANES-1, rows y-2 .. y
  logic [2:0][COLS-1:0] col_live;
  col_t [2:0][COLS-1:0] win1;
  col_t [2:0][     1:0] last1;
  logic                 last1_live;

  always_comb begin
    for (int r = 0; r < 3; r++) begin
      logic [O1_W-1:0] word;
      case (r)
        0: word = o1_rdata[slot1_pipe[1]];
        1: word = o1_rdata[!slot1_pipe[1]];
        default: word = cur_pipe[1];
      endcase
      for (int c = 0; c < 2; c++) begin
        win1[r][c] = last1[r][c];
        col_live[r][c] = last1_live && (beat2.x != '0);
      end
      for (int j = 0; j < DET_LANES; j++) begin
        win1[r][2+j] = word[j*O1_MAPS*CELL_W+:O1_MAPS*CELL_W];
        col_live[r][2+j] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last1_live <= 1'b0;
    end else if (beat2.valid) begin
      last1_live <= 1'b1;
    end
    if (beat2.valid) begin
      for (int r = 0; r < 3; r++) begin
        last1[r][0] <= win1[r][COLS-2];
        last1[r][1] <= win1[r][COLS-1];
      end
    end
  end

  // Octave 1 peaks: maps 1 and 2 at every centre of the beat
  bs_nms_cube_t    [DET_LANES-1:0][1:0] cube1;
  bs_nms_cube_ok_t [DET_LANES-1:0][1:0] cube1_ok;
  logic            [DET_LANES-1:0][1:0] peak1;
  logic            [DET_LANES-1:0][1:0] lap1;

  always_comb begin
    for (int j = 0; j < DET_LANES; j++) begin
      for (int p = 0; p < 2; p++) begin
        for (int s = 0; s < 3; s++) begin
          for (int r = 0; r < 3; r++) begin
            for (int c = 0; c < 3; c++) begin
              logic [CELL_W-1:0] cl;
              cl = win1[r][j+c][p+s];
              cube1[j][p][s][r][c] = cl[RESP_W-1:0];
              cube1_ok[j][p][s][r][c] = cl[RESP_W] && col_live[r][j+c] && beat2.rows1_ok;
            end
          end
        end
        lap1[j][p]  = win1[1][j+1][p+1][RESP_W+1];
        peak1[j][p] = beat2.valid && is_peak(cube1[j][p], cube1_ok[j][p]);
      end
    end
  end

  // Octave 2 window: even columns x-4, x-2, x, even rows y-4 .. y
  col_t [2:0][2:0] win2;
  col_t [2:0][1:0] last2;
  logic [2:0]      live2;
  logic            last2_live;

  always_comb begin
    for (int r = 0; r < 3; r++) begin
      logic [O2_W-1:0] word;
      case (r)
        0: word = o2_rdata[slot2_pipe[1]];
        1: word = o2_rdata[!slot2_pipe[1]];
        default: word = cur2_pipe[1];
      endcase
      win2[r][0] = last2[r][0];
      win2[r][1] = last2[r][1];
      win2[r][2] = word;
    end
    live2[0] = last2_live && (beat2.x > POS_W'(3));
    live2[1] = last2_live && (beat2.x > POS_W'(1));
    live2[2] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last2_live <= 1'b0;
    end else if (beat2.even) begin
      last2_live <= 1'b1;
    end
    if (beat2.even) begin
      for (int r = 0; r < 3; r++) begin
        last2[r][0] <= win2[r][1];
        last2[r][1] <= win2[r][2];
      end
    end
  end

  bs_nms_cube_t    [1:0] cube2;
  bs_nms_cube_ok_t [1:0] cube2_ok;
  logic            [1:0] peak2;
  logic            [1:0] lap2;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int s = 0; s < 3; s++) begin
        for (int r = 0; r < 3; r++) begin
          for (int c = 0; c < 3; c++) begin
            logic [CELL_W-1:0] cl;
            cl = win2[r][c][p+s];
            cube2[p][s][r][c] = cl[RESP_W-1:0];
            cube2_ok[p][s][r][c] = cl[RESP_W] && live2[c] && beat2.rows2_ok;
          end
        end
      end
      lap2[p]  = win2[1][1][p+1][RESP_W+1];
      peak2[p] = beat2.even && is_peak(cube2[p], cube2_ok[p]);
    end
  end

  // Pick the peak of each octave
  bs_nms_cube_t sel1_q;
  bs_nms_cube_t sel2_q;
  bs_nms_ent_t  meta1_q;
  bs_nms_ent_t  meta2_q;
  // The entry stage only needs the token fields of the beat
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t        beat3;
  logic         unused_eol;
  assign unused_eol = resp.eol;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    logic found1;
    logic found2;
    found1 = 1'b0;
    found2 = 1'b0;
    meta1_q.valid <= 1'b0;
    meta2_q.valid <= 1'b0;
    for (int j = 0; j < DET_LANES; j++) begin
      for (int p = 0; p < 2; p++) begin
        if (peak1[j][p] && !found1) begin
          found1 = 1'b1;
          sel1_q <= cube1[j][p];
          meta1_q <= '0;
          meta1_q.valid <= 1'b1;
          meta1_q.stream <= beat2.stream;
          meta1_q.scale <= SCALE_W'(p);
          meta1_q.x <= beat2.x + POS_W'(j) - 1'b1;
          meta1_q.y <= beat2.y - 1'b1;
          meta1_q.c <= cube1[j][p][1][1][1];
          meta1_q.lap <= lap1[j][p];
        end
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (peak2[p] && !found2) begin
        found2 = 1'b1;
        sel2_q <= cube2[p];
        meta2_q <= '0;
        meta2_q.valid <= 1'b1;
        meta2_q.stream <= beat2.stream;
        meta2_q.scale <= SCALE_W'(2 + p);
        meta2_q.x <= beat2.x - POS_W'(2);
        meta2_q.y <= beat2.y - POS_W'(2);
        meta2_q.c <= cube2[p][1][1][1];
        meta2_q.lap <= lap2[p];
      end
    end
    if (!rst_n) begin
      meta1_q.valid <= 1'b0;
      meta2_q.valid <= 1'b0;
    end
    beat3 <= beat2;
  end

  // Derivative terms, tokens in the first entry
  // Only the derivative fields of the two results are taken
  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk) begin
    bs_nms_ent_t d1;
    bs_nms_ent_t d2;
    d1 = derive(sel1_q);
    d2 = derive(sel2_q);
    ent1   <= meta1_q;
    ent1.g <= d1.g;
    ent1.a <= d1.a;
    ent1.b <= d1.b;
    ent2   <= meta2_q;
    ent2.g <= d2.g;
    ent2.a <= d2.a;
    ent2.b <= d2.b;
    if (beat3.tok_valid) begin
      ent1 <= '0;
      ent1.valid <= 1'b1;
      ent1.is_tok <= 1'b1;
      ent1.stream <= beat3.stream;
      ent1.tok <= beat3.tok;
    end
    if (!rst_n) begin
      ent1.valid <= 1'b0;
      ent2.valid <= 1'b0;
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign resp.hold = hold;

endmodule
