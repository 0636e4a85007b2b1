// Two-port RAM wrapper with the ports and timing of bs_ram_1r1w, for entries of at most
// half a macro word. With BS_ASAP7_MACROS defined two entries share one macro word, and
// the write mask keeps the other entry, so a narrow array takes half the macros.
module bs_ram_1r1w_pack #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    parameter  int RD_LAT = 2,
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

  logic [WIDTH-1:0] macro_q;

`ifdef BS_ASAP7_MACROS
  localparam int WORDS = (DEPTH + 1) / 2;
  localparam int WORD_ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;

  logic               rd_lane_q;
  logic [2*WIDTH-1:0] word_q;

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_lane_q <= rd_addr[0];
    end
  end

  bs_ram_1r1w_pack_macro #(
      .DEPTH(WORDS),
      .WIDTH(WIDTH)
  ) u_macro (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(WORD_ADDR_W'(wr_addr >> 1)),
      .wr_lane(wr_addr[0]),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(WORD_ADDR_W'(rd_addr >> 1)),
      .rd_data(word_q)
  );

  assign macro_q = rd_lane_q ? word_q[2*WIDTH-1:WIDTH] : word_q[WIDTH-1:0];
`else
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      macro_q <= mem[rd_addr];
    end
  end
`endif

  if (RD_LAT == 2) begin : g_out_reg
    always_ff @(posedge clk) begin
      rd_data <= macro_q;
    end
  end else begin : g_no_out_reg
    assign rd_data = macro_q;
  end

endmodule
