// Top-level testbench of bs_top. The build's file list sets the parameters with -G.
module tb_top #(
    parameter int NUM_STREAMS = 4,
    parameter int NUM_ENGINES = 3,
    parameter int MAX_WIDTH = 1280,
    parameter int MAX_HEIGHT = 800,
    parameter bit ORIENT_EN = 1'b1,
    parameter bit OCTAVE2_EN = 1'b1,
    parameter int DET_LANES = 2,
    parameter int QUEUE_DEPTH = 64,
    parameter int AXI_ADDR_W = 40,
    parameter int AXI_ID_W = 2,
    parameter int MATCH_PTS = 2560
);
  import bs_tb_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  bs_tb_sys_if sys_if (.clk(clk));
  bs_tb_apb_if apb_if (.clk(clk));
  bs_tb_axi_if axi_if (.clk(clk));
  bs_tb_axis_if axis_if[4] (.clk(clk));

  logic [  NUM_STREAMS-1:0] s_axis_tvalid;
  logic [  NUM_STREAMS-1:0] s_axis_tready;
  logic [NUM_STREAMS*8-1:0] s_axis_tdata;
  logic [  NUM_STREAMS-1:0] s_axis_tuser;
  logic [  NUM_STREAMS-1:0] s_axis_tlast;
  logic [  NUM_STREAMS-1:0] irq;
  logic [     AXI_ID_W-1:0] awid;
  logic [   AXI_ADDR_W-1:0] awaddr;

  // Camera ports
  for (genvar k = 0; k < 4; k++) begin : g_axis
    if (k < NUM_STREAMS) begin : g_used
      assign s_axis_tvalid[k]     = axis_if[k].tvalid;
      assign s_axis_tdata[8*k+:8] = axis_if[k].tdata;
      assign s_axis_tuser[k]      = axis_if[k].tuser;
      assign s_axis_tlast[k]      = axis_if[k].tlast;
      assign axis_if[k].tready    = s_axis_tready[k];
      assign sys_if.irq[k]        = irq[k];
    end else begin : g_unused
      assign axis_if[k].tready = 1'b0;
      assign sys_if.irq[k]     = 1'b0;
    end
  end

  assign axi_if.awid   = 2'(awid);
  assign axi_if.awaddr = 40'(awaddr);

  // A netlist has its parameters built in
`ifdef BS_TB_NETLIST
  bs_top u_dut (
`else
  bs_top #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_ENGINES(NUM_ENGINES),
      .MAX_WIDTH  (MAX_WIDTH),
      .MAX_HEIGHT (MAX_HEIGHT),
      .ORIENT_EN  (ORIENT_EN),
      .OCTAVE2_EN (OCTAVE2_EN),
      .DET_LANES  (DET_LANES),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .AXI_ADDR_W (AXI_ADDR_W),
      .AXI_ID_W   (AXI_ID_W),
      .MATCH_PTS  (MATCH_PTS)
  ) u_dut (
`endif
      .clk          (clk),
      .rst_n        (sys_if.rst_n),
      .psel         (apb_if.psel),
      .penable      (apb_if.penable),
      .pwrite       (apb_if.pwrite),
      .paddr        (apb_if.paddr),
      .pwdata       (apb_if.pwdata),
      .pstrb        (apb_if.pstrb),
      .pprot        (apb_if.pprot),
      .prdata       (apb_if.prdata),
      .pready       (apb_if.pready),
      .pslverr      (apb_if.pslverr),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .m_axi_awvalid(axi_if.awvalid),
      .m_axi_awready(axi_if.awready),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (axi_if.awlen),
      .m_axi_awsize (axi_if.awsize),
      .m_axi_awburst(axi_if.awburst),
      .m_axi_awlock (axi_if.awlock),
      .m_axi_awcache(axi_if.awcache),
      .m_axi_awprot (axi_if.awprot),
      .m_axi_awqos  (axi_if.awqos),
      .m_axi_wvalid (axi_if.wvalid),
      .m_axi_wready (axi_if.wready),
      .m_axi_wdata  (axi_if.wdata),
      .m_axi_wstrb  (axi_if.wstrb),
      .m_axi_wlast  (axi_if.wlast),
      .m_axi_bvalid (axi_if.bvalid),
      .m_axi_bready (axi_if.bready),
      .m_axi_bid    (AXI_ID_W'(axi_if.bid)),
      .m_axi_bresp  (axi_if.bresp),
      .irq          (irq)
  );

  // Ports that must be quiet while rst_n is low
  always @(posedge clk) begin
    if (sys_if.rst_n === 1'b0) begin
      if (apb_if.pready !== 1'b0) bs_tb_log::error("pready high in reset");
      if (axi_if.bready !== 1'b0) bs_tb_log::error("bready high in reset");
      if (axi_if.awvalid !== 1'b0 || axi_if.wvalid !== 1'b0)
        bs_tb_log::error("awvalid or wvalid high in reset");
      if (s_axis_tready !== '0) bs_tb_log::error("tready high in reset");
      if (irq !== '0) bs_tb_log::error("irq high in reset");
    end else if ($isunknown(irq)) begin
      bs_tb_log::error("irq unknown out of reset");
    end
  end

  // Test
  initial begin
    bs_tb_build_t build;
    bs_tb_env env;
    build.num_streams = NUM_STREAMS;
    build.num_engines = NUM_ENGINES;
    build.max_width = MAX_WIDTH;
    build.max_height = MAX_HEIGHT;
    build.orient_en = ORIENT_EN;
    build.octave2_en = OCTAVE2_EN;
    build.det_lanes = DET_LANES;
    build.queue_depth = QUEUE_DEPTH;
    build.match_pts = MATCH_PTS;
    env = new(build, sys_if, apb_if, axi_if, axis_if[0], axis_if[1], axis_if[2], axis_if[3]);
    bs_tb_tests::bs_tb_run_test(env);
  end

endmodule
