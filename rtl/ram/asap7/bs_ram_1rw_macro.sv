// Single-port RAM built from ASAP7 fakeram macros, tiled to DEPTH x WIDTH. The macro
// shape with the smallest total area is chosen at elaboration. Read latency is one
// cycle, like the behavioural model in bs_ram_1rw.
module bs_ram_1rw_macro #(
    parameter  int DEPTH  = 1024,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  typedef enum int {
    SHAPE_256X32,
    SHAPE_256X64,
    SHAPE_256X128,
    SHAPE_2048X39,
    SHAPE_64X28,
    SHAPE_512X8
  } shape_e;

  localparam int NUM_SHAPES = 6;
  localparam int SHAPE_DEPTH[NUM_SHAPES] = '{256, 256, 256, 2048, 64, 512};
  localparam int SHAPE_WIDTH[NUM_SHAPES] = '{32, 64, 128, 39, 28, 8};
  // Macro areas in 0.01 um^2, from the LEF sizes
  localparam int SHAPE_AREA[NUM_SHAPES] = '{35112, 70224, 140448, 338698, 8778, 17556};

  function automatic int pick_shape();
    int best = 0;
    int best_area = -1;
    for (int i = 0; i < NUM_SHAPES; i++) begin
      int tiles = ((DEPTH + SHAPE_DEPTH[i] - 1) / SHAPE_DEPTH[i]) *
          ((WIDTH + SHAPE_WIDTH[i] - 1) / SHAPE_WIDTH[i]);
      if (best_area < 0 || tiles * SHAPE_AREA[i] < best_area) begin
        best = i;
        best_area = tiles * SHAPE_AREA[i];
      end
    end
    return best;
  endfunction

  localparam int SHAPE = pick_shape();
  localparam int MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
  localparam int MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [MACRO_ADDR_W-1:0] macro_addr;
  logic [ROW_W-1:0] row_sel;
  logic [ROW_W-1:0] row_sel_q;
  logic [COLS*MACRO_WIDTH-1:0] wide_wdata;
  logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;

  assign macro_addr = MACRO_ADDR_W'(addr);
  assign wide_wdata = (COLS * MACRO_WIDTH)'(wdata);
  if (ROWS > 1) begin : g_row_sel
    assign row_sel = ROW_W'(addr >> MACRO_ADDR_W);
  end else begin : g_one_row
    assign row_sel = '0;
  end

  always_ff @(posedge clk) begin
    if (en && !we) begin
      row_sel_q <= row_sel;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic row_en;
    assign row_en = en && (row_sel == ROW_W'(row));
    for (genvar col = 0; col < COLS; col++) begin : g_col
      logic [MACRO_WIDTH-1:0] part_rdata;
      if (SHAPE == SHAPE_256X32) begin : g_m
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (row_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wide_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (part_rdata)
        );
      end else if (SHAPE == SHAPE_256X64) begin : g_m
        fakeram_256x64 u_macro (
            .clk    (clk),
            .ce_in  (row_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wide_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (part_rdata)
        );
      end else if (SHAPE == SHAPE_256X128) begin : g_m
        fakeram_256x128 u_macro (
            .clk    (clk),
            .ce_in  (row_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wide_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (part_rdata)
        );
      end else if (SHAPE == SHAPE_2048X39) begin : g_m
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (row_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wide_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (part_rdata)
        );
      end else if (SHAPE == SHAPE_64X28) begin : g_m
        fakeram7_64x28 u_macro (
            .clk    (clk),
            .ce_in  (row_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wide_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (part_rdata)
        );
      end else begin : g_m
        fakeram_512x8 u_macro (
            .clk    (clk),
            .ce_in  (row_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wide_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (part_rdata)
        );
      end
      assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = part_rdata;
    end
  end

  assign rdata = row_rdata[row_sel_q][WIDTH-1:0];

endmodule
