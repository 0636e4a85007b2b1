// Single-port RAM wrapper. A read returns data RD_LAT cycles after the enable; a write
// cycle performs no read and leaves the read data unchanged. With RD_LAT = 2 the macro
// output is registered inside the wrapper.
module bs_ram_1rw #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int RD_LAT = 2,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] macro_q;

  always_ff @(posedge clk) begin
    if (en && we) begin
      mem[addr] <= wdata;
    end else if (en) begin
      macro_q <= mem[addr];
    end
  end

  if (RD_LAT == 2) begin : g_out_reg
    logic rd_q;
    always_ff @(posedge clk) begin
      rd_q <= en && !we;
      if (rd_q) begin
        rdata <= macro_q;
      end
    end
  end else begin : g_no_out_reg
    assign rdata = macro_q;
  end

endmodule
