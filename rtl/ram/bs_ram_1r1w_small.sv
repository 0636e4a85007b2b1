// Two-port RAM wrapper for arrays of 4,096 bits or less that are still worth a macro,
// because a read port on flops would be a full multiplexer. Ports and timing are those
// of bs_ram_1r1w. With BS_ASAP7_MACROS defined the array is always built from macros.
module bs_ram_1r1w_small #(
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
  bs_ram_1r1w_macro #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_macro (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(macro_q)
  );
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
