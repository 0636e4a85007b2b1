// Two-port RAM wrapper, one read and one write port on one clock. A read of the address
// being written in the same cycle returns the old data. Read data appears RD_LAT cycles
// after the read enable and holds until the next read.
module bs_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int RD_LAT = 2,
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

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] macro_q;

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

  if (RD_LAT == 2) begin : g_out_reg
    always_ff @(posedge clk) begin
      rd_data <= macro_q;
    end
  end else begin : g_no_out_reg
    assign rd_data = macro_q;
  end

endmodule
