// Test plan cover points seen at the ports of bs_top
module bs_cov_top #(
    parameter int AXI_ADDR_W = 40
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic                  pready,
    input logic [          11:0] paddr,
    input logic [          31:0] prdata,
    input logic                  awvalid,
    input logic                  awready,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [           7:0] awlen,
    input logic                  wvalid,
    input logic                  wready,
    input logic                  wlast,
    input logic [         127:0] wdata,
    input logic                  bvalid,
    input logic                  bready
);

  localparam int DEPTH = 16;
  localparam int PTR_W = $clog2(DEPTH);

  // Bursts from address handshake to response
  logic aw_take;
  logic w_take;
  logic b_take;
  logic [4:0] outstanding;

  assign aw_take = awvalid && awready;
  assign w_take  = wvalid && wready;
  assign b_take  = bvalid && bready;

  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + 5'(aw_take) - 5'(b_take);
  end

  // Record headers. Write data follows the order of the addresses, and a burst opens a record
  // unless it is the second part of a record split at a 4 KB boundary, which starts on the
  // boundary with fewer than nine beats.
  logic             w_first;
  logic             aw_opens        [DEPTH];
  logic [     18:0] w_header        [DEPTH];
  logic [PTR_W-1:0] aw_write;
  logic [PTR_W-1:0] aw_read;
  logic [  PTR_W:0] aw_count;
  logic [PTR_W-1:0] w_write;
  logic [PTR_W-1:0] w_read;
  logic [  PTR_W:0] w_count;
  logic             pair;
  logic             header_valid;
  logic [     18:0] header;
  logic [      1:0] scale;
  logic [      2:0] octant;
  logic             upright;

  assign pair    = aw_count != '0 && w_count != '0;
  assign scale   = header[1:0];
  assign upright = header[2];
  assign octant  = header[18:16];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_first <= 1'b1;
      aw_write <= '0;
      aw_read <= '0;
      aw_count <= '0;
      w_write <= '0;
      w_read <= '0;
      w_count <= '0;
      header_valid <= 1'b0;
      header <= '0;
    end else begin
      if (w_take) w_first <= wlast;
      if (aw_take) begin
        aw_opens[aw_write] <= !(awaddr[11:0] == 12'h000 && awlen < 8'd8);
        aw_write <= aw_write + 1'b1;
      end
      if (w_take && w_first) begin
        w_header[w_write] <= {wdata[63:48], wdata[41], wdata[33:32]};
        w_write <= w_write + 1'b1;
      end
      header_valid <= pair && aw_opens[aw_read];
      if (pair) begin
        header  <= w_header[w_read];
        aw_read <= aw_read + 1'b1;
        w_read  <= w_read + 1'b1;
      end
      aw_count <= aw_count + (PTR_W + 1)'(aw_take) - (PTR_W + 1)'(pair);
      w_count  <= w_count + (PTR_W + 1)'(w_take && w_first) - (PTR_W + 1)'(pair);
    end
  end

  // Statistics reads of a stream's drop counters that return a nonzero count
  logic       read_done;
  logic       stream_page;
  logic [7:0] offset;

  assign read_done   = psel && penable && pready && !pwrite;
  assign stream_page = paddr[11:8] >= 4'd1 && paddr[11:8] <= 4'd4;
  assign offset      = paddr[7:0];

  cp_outstanding_8 :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == 5'd8);

  cp_scale_0 :
  cover property (@(posedge clk) disable iff (!rst_n) header_valid && scale == 2'd0);
  cp_scale_1 :
  cover property (@(posedge clk) disable iff (!rst_n) header_valid && scale == 2'd1);
  cp_scale_2 :
  cover property (@(posedge clk) disable iff (!rst_n) header_valid && scale == 2'd2);
  cp_scale_3 :
  cover property (@(posedge clk) disable iff (!rst_n) header_valid && scale == 2'd3);

  // Angle octants of oriented records
  cp_octant_0 :
  cover property (@(posedge clk) disable iff (!rst_n) header_valid && !upright && octant == 3'd0);
  cp_octant_1 :
  cover property (@(posedge clk) disable iff (!rst_n) header_valid && !upright && octant == 3'd1);
  cp_octant_2 :
  cover property (@(posedge clk) disable iff (!rst_n) header_valid && !upright && octant == 3'd2);
  cp_octant_3 :
  cover property (@(posedge clk) disable iff (!rst_n) header_valid && !upright && octant == 3'd3);
  cp_octant_4 :
  cover property (@(posedge clk) disable iff (!rst_n) header_valid && !upright && octant == 3'd4);
  cp_octant_5 :
  cover property (@(posedge clk) disable iff (!rst_n) header_valid && !upright && octant == 3'd5);
  cp_octant_6 :
  cover property (@(posedge clk) disable iff (!rst_n) header_valid && !upright && octant == 3'd6);
  cp_octant_7 :
  cover property (@(posedge clk) disable iff (!rst_n) header_valid && !upright && octant == 3'd7);

  cp_drop_deadline :
  cover property (@(posedge clk) disable iff (!rst_n)
    read_done && stream_page && offset == 8'h98 && prdata != '0);
  cp_drop_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    read_done && stream_page && offset == 8'h9C && prdata != '0);
  cp_drop_stale :
  cover property (@(posedge clk) disable iff (!rst_n)
    read_done && stream_page && offset == 8'hA4 && prdata != '0);
  cp_drop_window :
  cover property (@(posedge clk) disable iff (!rst_n)
    read_done && stream_page && offset == 8'hA8 && prdata != '0);
  cp_drop_bus_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    read_done && stream_page && offset == 8'hAC && prdata != '0);

endmodule

bind bs_top bs_cov_top #(
    .AXI_ADDR_W(AXI_ADDR_W)
) u_cov_top (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pready(pready),
    .paddr(paddr),
    .prdata(prdata),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .awaddr(m_axi_awaddr),
    .awlen(m_axi_awlen),
    .wvalid(m_axi_wvalid),
    .wready(m_axi_wready),
    .wlast(m_axi_wlast),
    .wdata(m_axi_wdata),
    .bvalid(m_axi_bvalid),
    .bready(m_axi_bready)
);
