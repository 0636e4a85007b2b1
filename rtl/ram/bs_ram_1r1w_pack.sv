// Two-port RAM wrapper with the ports and read timing of bs_ram_1r1w, for entries of at
// most half a macro word. With BS_ASAP7_MACROS defined two entries share one macro word,
// and the write mask keeps the other entry, so a narrow array takes half the macros.
// Writes are registered and replicated next to the macros, so a write lands one cycle
// after it is presented. A read in that cycle of the same entry gets the written value
// forwarded, which keeps the timing of bs_ram_1r1w.
module bs_ram_1r1w_pack #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    parameter  int RD_LAT = 2,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] macro_q;

  // Write pipeline for the forward
  logic              wr_en_q;
  logic              wr_en_qq;
  logic [ADDR_W-1:0] wr_addr_q;
  logic [ADDR_W-1:0] wr_addr_qq;
  logic [ WIDTH-1:0] wr_data_q;
  logic [ WIDTH-1:0] wr_data_qq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_en_q  <= 1'b0;
      wr_en_qq <= 1'b0;
    end else begin
      wr_en_q  <= wr_en;
      wr_en_qq <= wr_en_q;
    end
    wr_addr_q  <= wr_addr;
    wr_addr_qq <= wr_addr_q;
    wr_data_q  <= wr_data;
    wr_data_qq <= wr_data_q;
  end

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
      .rst_n  (rst_n),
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
    if (wr_en_q) begin
      mem[wr_addr_q] <= wr_data_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      macro_q <= mem[rd_addr];
    end
  end
`endif

  // Forward of the write that landed with the read
  logic              rd_en_q;
  logic [ADDR_W-1:0] rd_addr_q;
  logic              forward;
  logic [ WIDTH-1:0] read_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_en_q <= 1'b0;
    end else begin
      rd_en_q <= rd_en;
    end
    if (rd_en) begin
      rd_addr_q <= rd_addr;
    end
  end

  assign forward = rd_en_q && wr_en_qq && (rd_addr_q == wr_addr_qq);
  assign read_value = forward ? wr_data_qq : macro_q;

  if (RD_LAT == 2) begin : g_out_reg
    always_ff @(posedge clk) begin
      rd_data <= read_value;
    end
  end else begin : g_no_out_reg
    assign rd_data = read_value;
  end

endmodule
