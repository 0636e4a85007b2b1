// Two-port RAM built from ASAP7 fakeregfile macros (one read, one write port), tiled
// to DEPTH x WIDTH with the smallest total area. Read latency is one cycle. With
// ADDR_REG set, the addresses come one cycle early and each group of macro rows
// registers its own copy of them.
module bs_ram_1r1w_macro #(
    parameter  int DEPTH    = 1024,
    parameter  int WIDTH    = 32,
    parameter  bit ADDR_REG = 1'b0,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  typedef enum int {
    SHAPE_128X64,
    SHAPE_64X64,
    SHAPE_32X46
  } shape_e;

  localparam int NUM_SHAPES = 3;
  localparam int SHAPE_DEPTH[NUM_SHAPES] = '{128, 64, 32};
  localparam int SHAPE_WIDTH[NUM_SHAPES] = '{64, 64, 46};
  // Macro areas in 0.01 um^2, from the LEF sizes
  localparam int SHAPE_AREA[NUM_SHAPES] = '{28090, 23408, 10214};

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

  // A group's address registers load at most 16 macros per net
  localparam int GROUP_ROWS = (COLS >= 16) ? 1 : 16 / COLS;
  localparam int GROUPS = (ROWS + GROUP_ROWS - 1) / GROUP_ROWS;

  logic [GROUPS-1:0][ADDR_W-1:0] group_waddr;
  logic [GROUPS-1:0][ADDR_W-1:0] group_raddr;
  logic [ROW_W-1:0] rd_row;
  logic [ROW_W-1:0] rd_row_q;
  logic [COLS*MACRO_WIDTH-1:0] wide_wdata;
  logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;

  // Address copies. Keep stops Yosys from merging the equal registers back into one,
  // whose nets would load every address pin of the array.
  if (ADDR_REG) begin : g_addr_reg
    for (genvar g = 0; g < GROUPS; g++) begin : g_copy
      (* keep *)
      always_ff @(posedge clk) begin
        group_waddr[g] <= wr_addr;
        group_raddr[g] <= rd_addr;
      end
    end
  end else begin : g_addr
    for (genvar g = 0; g < GROUPS; g++) begin : g_copy
      assign group_waddr[g] = wr_addr;
      assign group_raddr[g] = rd_addr;
    end
  end

  assign wide_wdata = (COLS * MACRO_WIDTH)'(wr_data);
  if (ROWS > 1) begin : g_row_sel
    assign rd_row = ROW_W'(group_raddr[0] >> MACRO_ADDR_W);
  end else begin : g_one_row
    assign rd_row = '0;
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_row_q <= rd_row;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    localparam int GROUP = row / GROUP_ROWS;

    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] row_rd_row;
    logic row_wen;
    logic row_ren;
    if (ROWS > 1) begin : g_row_sel
      assign wr_row = ROW_W'(group_waddr[GROUP] >> MACRO_ADDR_W);
      assign row_rd_row = ROW_W'(group_raddr[GROUP] >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign wr_row = '0;
      assign row_rd_row = '0;
    end
    assign row_wen = wr_en && (wr_row == ROW_W'(row));
    assign row_ren = rd_en && (row_rd_row == ROW_W'(row));
    for (genvar col = 0; col < COLS; col++) begin : g_col
      logic [MACRO_WIDTH-1:0] part_rdata;
      if (SHAPE == SHAPE_128X64) begin : g_m
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .wen_in   (row_wen),
            .waddr_in (MACRO_ADDR_W'(group_waddr[GROUP])),
            .wdata_in (wide_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (clk),
            .ren_in   (row_ren),
            .raddr_in (MACRO_ADDR_W'(group_raddr[GROUP])),
            .rdata_out(part_rdata)
        );
      end else if (SHAPE == SHAPE_64X64) begin : g_m
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .wen_in   (row_wen),
            .waddr_in (MACRO_ADDR_W'(group_waddr[GROUP])),
            .wdata_in (wide_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (clk),
            .ren_in   (row_ren),
            .raddr_in (MACRO_ADDR_W'(group_raddr[GROUP])),
            .rdata_out(part_rdata)
        );
      end else begin : g_m
        fakeregfile_32x46 u_macro (
            .wclk     (clk),
            .wen_in   (row_wen),
            .waddr_in (MACRO_ADDR_W'(group_waddr[GROUP])),
            .wdata_in (wide_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (clk),
            .ren_in   (row_ren),
            .raddr_in (MACRO_ADDR_W'(group_raddr[GROUP])),
            .rdata_out(part_rdata)
        );
      end
      assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = part_rdata;
    end
  end

  assign rd_data = row_rdata[rd_row_q][WIDTH-1:0];

endmodule
