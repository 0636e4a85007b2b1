// Two-port RAM with the ports and timing of bs_ram_1r1w, built on its ADDR_REG form
module bs_ram_1r1w_late #(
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

  logic             wr_en_q;
  logic [WIDTH-1:0] wr_data_q;
  logic             rd_en_q;

  // A late access needs a registered output to drop
  if (RD_LAT != 2) begin : g_bad_latency
    $error("bs_ram_1r1w_late takes RD_LAT 2 only");
  end

  // Every access lands one cycle late and the read loses its output register, so the
  // caller sees the usual timing while the macros get their own address copies. Both
  // ports move alike, so a read of the row written in the same cycle still gets old data.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_en_q <= 1'b0;
      rd_en_q <= 1'b0;
    end else begin
      wr_en_q <= wr_en;
      rd_en_q <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    wr_data_q <= wr_data;
  end

  bs_ram_1r1w #(
      .DEPTH   (DEPTH),
      .WIDTH   (WIDTH),
      .RD_LAT  (1),
      .ADDR_REG(1'b1)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en_q),
      .wr_addr(wr_addr),
      .wr_data(wr_data_q),
      .rd_en  (rd_en_q),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

endmodule
