// Two-port RAM of DEPTH words, each two lanes of WIDTH bits, built from ASAP7
// fakeregfile macros and tiled with the smallest total area. A write goes to one lane
// under the macro's write mask and lands one cycle after it is presented, because the
// write port is registered once per group of macro rows. Read latency is one cycle and
// returns both lanes.
module bs_ram_1r1w_pack_macro #(
    parameter  int DEPTH  = 1024,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               wr_en,
    input  logic [ ADDR_W-1:0] wr_addr,
    input  logic               wr_lane,
    input  logic [  WIDTH-1:0] wr_data,
    input  logic               rd_en,
    input  logic [ ADDR_W-1:0] rd_addr,
    output logic [2*WIDTH-1:0] rd_data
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
          ((2 * WIDTH + SHAPE_WIDTH[i] - 1) / SHAPE_WIDTH[i]);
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
  localparam int WORD_W = 2 * WIDTH;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WORD_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // A group's write registers load at most 16 macros per net
  localparam int GROUP_ROWS = (COLS >= 16) ? 1 : 16 / COLS;
  localparam int GROUPS = (ROWS + GROUP_ROWS - 1) / GROUP_ROWS;

  logic [ROW_W-1:0] rd_row;
  logic [ROW_W-1:0] rd_row_q;
  logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;

  if (ROWS > 1) begin : g_row_sel
    assign rd_row = ROW_W'(rd_addr >> MACRO_ADDR_W);
  end else begin : g_one_row
    assign rd_row = '0;
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_row_q <= rd_row;
    end
  end

  // Write registers, one copy per group
  logic [GROUPS-1:0]             group_wen;
  logic [GROUPS-1:0]             group_lane;
  logic [GROUPS-1:0][ADDR_W-1:0] group_addr;
  logic [GROUPS-1:0][ WIDTH-1:0] group_data;

  for (genvar g = 0; g < GROUPS; g++) begin : g_wr_copy
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        group_wen[g] <= 1'b0;
      end else begin
        group_wen[g] <= wr_en;
      end
      group_lane[g] <= wr_lane;
      group_addr[g] <= wr_addr;
      group_data[g] <= wr_data;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    localparam int GROUP = row / GROUP_ROWS;

    logic [ROW_W-1:0] wr_row;
    logic [COLS*MACRO_WIDTH-1:0] wide_wdata;
    logic row_wen;
    logic row_ren;
    if (ROWS > 1) begin : g_wr_row
      assign wr_row = ROW_W'(group_addr[GROUP] >> MACRO_ADDR_W);
    end else begin : g_wr_one
      assign wr_row = '0;
    end
    assign wide_wdata = (COLS * MACRO_WIDTH)'({group_data[GROUP], group_data[GROUP]});
    assign row_wen = group_wen[GROUP] && (wr_row == ROW_W'(row));
    assign row_ren = rd_en && (rd_row == ROW_W'(row));

    // Each row makes its own lane enables, which changes nothing for the macro but
    // gives every row its own mask nets. One shared net per lane would load every
    // mask pin of the array, over 500 pins, which no floorplan timing can meet.
    logic [1:0] lane_wen;
    logic [COLS*MACRO_WIDTH-1:0] row_wmask;
    assign lane_wen  = {row_wen && group_lane[GROUP], row_wen && !group_lane[GROUP]};
    assign row_wmask = (COLS * MACRO_WIDTH)'({{WIDTH{lane_wen[1]}}, {WIDTH{lane_wen[0]}}});
    for (genvar col = 0; col < COLS; col++) begin : g_col
      logic [MACRO_WIDTH-1:0] part_rdata;
      if (SHAPE == SHAPE_128X64) begin : g_m
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .wen_in   (row_wen),
            .waddr_in (MACRO_ADDR_W'(group_addr[GROUP])),
            .wdata_in (wide_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (row_wmask[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rclk     (clk),
            .ren_in   (row_ren),
            .raddr_in (MACRO_ADDR_W'(rd_addr)),
            .rdata_out(part_rdata)
        );
      end else if (SHAPE == SHAPE_64X64) begin : g_m
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .wen_in   (row_wen),
            .waddr_in (MACRO_ADDR_W'(group_addr[GROUP])),
            .wdata_in (wide_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (row_wmask[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rclk     (clk),
            .ren_in   (row_ren),
            .raddr_in (MACRO_ADDR_W'(rd_addr)),
            .rdata_out(part_rdata)
        );
      end else begin : g_m
        fakeregfile_32x46 u_macro (
            .wclk     (clk),
            .wen_in   (row_wen),
            .waddr_in (MACRO_ADDR_W'(group_addr[GROUP])),
            .wdata_in (wide_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (row_wmask[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rclk     (clk),
            .ren_in   (row_ren),
            .raddr_in (MACRO_ADDR_W'(rd_addr)),
            .rdata_out(part_rdata)
        );
      end
      assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = part_rdata;
    end
  end

  assign rd_data = row_rdata[rd_row_q][WORD_W-1:0];

endmodule
