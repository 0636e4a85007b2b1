// Two-port RAM wrapper, one read and one write port on one clock. A read of the address
// being written in the same cycle returns the old data. Read data appears RD_LAT cycles
// after the read enable and holds until the next read. With BS_ASAP7_MACROS defined,
// arrays over 4,096 bits are built from the PDK's macros. With ADDR_REG set, both
// addresses are presented one cycle ahead of their enables and registered inside, which
// lets the macro build keep one copy of the address per group of macros.
module bs_ram_1r1w #(
    parameter  int DEPTH    = 64,
    parameter  int WIDTH    = 32,
    parameter  int RD_LAT   = 2,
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

`ifdef BS_ASAP7_MACROS
  localparam bit USE_MACRO = DEPTH * WIDTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  logic [WIDTH-1:0] macro_q;

  if (USE_MACRO) begin : g_macro
    bs_ram_1r1w_macro #(
        .DEPTH   (DEPTH),
        .WIDTH   (WIDTH),
        .ADDR_REG(ADDR_REG)
    ) u_macro (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(macro_q)
    );
  end else begin : g_array
    logic [ WIDTH-1:0] mem         [DEPTH];
    logic [ADDR_W-1:0] mem_wr_addr;
    logic [ADDR_W-1:0] mem_rd_addr;

    if (ADDR_REG) begin : g_addr_reg
      always_ff @(posedge clk) begin
        mem_wr_addr <= wr_addr;
        mem_rd_addr <= rd_addr;
      end
    end else begin : g_addr
      assign mem_wr_addr = wr_addr;
      assign mem_rd_addr = rd_addr;
    end

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[mem_wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        macro_q <= mem[mem_rd_addr];
      end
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
