// Single-port RAM wrapper. A read returns data RD_LAT cycles after the enable; a write
// cycle performs no read and leaves the read data unchanged. With RD_LAT = 2 the macro
// output is registered inside the wrapper. With BS_ASAP7_MACROS defined, arrays over
// 4,096 bits are built from the PDK's macros.
module bs_ram_1rw #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    parameter  int RD_LAT = 2,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef BS_ASAP7_MACROS
  localparam bit USE_MACRO = DEPTH * WIDTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  logic [WIDTH-1:0] macro_q;

  if (USE_MACRO) begin : g_macro
    bs_ram_1rw_macro #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(macro_q)
    );
  end else begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end else if (en) begin
        macro_q <= mem[addr];
      end
    end
  end

  if (RD_LAT == 2) begin : g_out_reg
    always_ff @(posedge clk) begin
      rdata <= macro_q;
    end
  end else begin : g_no_out_reg
    assign rdata = macro_q;
  end

endmodule
