// Reset of the synthesized bs_top of the layout build in Icarus, from X
`timescale 1ns / 1ps
module tb_top_gate;

  // Layout build. Icarus cannot read the packages of bs_top, so the widths are numbers.
  localparam int NUM_STREAMS = 2;
  localparam int RESET_CYCLES = 10;
  localparam int KNOWN_CYCLES = 20;
  localparam logic [31:0] ID = 32'h4253_5246;
  localparam logic [31:0] PARAM0 = 32'h0040_0712;
  localparam logic [31:0] PARAM1 = 32'h0320_0140;
  localparam logic [31:0] PARAM2 = 32'h0000_0100;
  localparam logic [31:0] VERSION = 32'h0001_0001;

  logic                     clk = 1'b0;
  logic                     rst_n;
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic [             11:0] paddr;
  logic [             31:0] pwdata;
  logic [              3:0] pstrb;
  logic [              2:0] pprot;
  logic [             31:0] prdata;
  logic                     pready;
  logic                     pslverr;
  logic [  NUM_STREAMS-1:0] s_axis_tvalid;
  logic [  NUM_STREAMS-1:0] s_axis_tready;
  logic [NUM_STREAMS*8-1:0] s_axis_tdata;
  logic [  NUM_STREAMS-1:0] s_axis_tuser;
  logic [  NUM_STREAMS-1:0] s_axis_tlast;
  logic                     awvalid;
  logic                     awready;
  logic [              1:0] awid;
  logic [             39:0] awaddr;
  logic [              7:0] awlen;
  logic [              2:0] awsize;
  logic [              1:0] awburst;
  logic                     awlock;
  logic [              3:0] awcache;
  logic [              2:0] awprot;
  logic [              3:0] awqos;
  logic                     wvalid;
  logic                     wready;
  logic [            127:0] wdata;
  logic [             15:0] wstrb;
  logic                     wlast;
  logic                     bvalid;
  logic                     bready;
  logic [              1:0] bid;
  logic [              1:0] bresp;
  logic [  NUM_STREAMS-1:0] irq;

  always #1.1765 clk = !clk;

  bs_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awlock (awlock),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_awqos  (awqos),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .irq          (irq)
  );

  int errors = 0;

  task automatic fail(input string what);
    $display("ERROR %0t: %s", $time, what);
    errors++;
  endtask

  // Control outputs at the ports
  function automatic string unknown_outputs();
    string names = "";
    if ($isunknown(pready)) names = {names, " pready"};
    if ($isunknown(pslverr)) names = {names, " pslverr"};
    if ($isunknown(s_axis_tready)) names = {names, " s_axis_tready"};
    if ($isunknown(awvalid)) names = {names, " m_axi_awvalid"};
    if ($isunknown(awid)) names = {names, " m_axi_awid"};
    if ($isunknown(awaddr)) names = {names, " m_axi_awaddr"};
    if ($isunknown(awlen)) names = {names, " m_axi_awlen"};
    if ($isunknown(awsize)) names = {names, " m_axi_awsize"};
    if ($isunknown(awburst)) names = {names, " m_axi_awburst"};
    if ($isunknown(awlock)) names = {names, " m_axi_awlock"};
    if ($isunknown(awcache)) names = {names, " m_axi_awcache"};
    if ($isunknown(awprot)) names = {names, " m_axi_awprot"};
    if ($isunknown(awqos)) names = {names, " m_axi_awqos"};
    if ($isunknown(wvalid)) names = {names, " m_axi_wvalid"};
    if ($isunknown(wstrb)) names = {names, " m_axi_wstrb"};
    if ($isunknown(wlast)) names = {names, " m_axi_wlast"};
    if ($isunknown(bready)) names = {names, " m_axi_bready"};
    if ($isunknown(irq)) names = {names, " irq"};
    return names;
  endfunction

  // Valids and readies that must be low while reset is asserted
  function automatic string raised_in_reset();
    string names = "";
    if (pready !== 1'b0) names = {names, " pready"};
    if (s_axis_tready !== '0) names = {names, " s_axis_tready"};
    if (awvalid !== 1'b0) names = {names, " m_axi_awvalid"};
    if (wvalid !== 1'b0) names = {names, " m_axi_wvalid"};
    if (bready !== 1'b0) names = {names, " m_axi_bready"};
    if (irq !== '0) names = {names, " irq"};
    return names;
  endfunction

  // One APB read, inputs moved 0.3 ns after the rising edge
  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic error);
    #0.3;
    psel = 1'b1;
    paddr = addr;
    pwrite = 1'b0;
    @(posedge clk);
    #0.3;
    penable = 1'b1;
    for (int wait_cycles = 0; wait_cycles < 16; wait_cycles++) begin
      @(posedge clk);
      #0.1;
      if (pready === 1'b1) break;
    end
    if (pready !== 1'b1) fail($sformatf("no pready on a read of %03h", addr));
    data = prdata;
    error = pslverr;
    #0.2;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic check_register(input logic [11:0] addr, input logic [31:0] expected,
                                input string name);
    logic [31:0] data;
    logic error;
    apb_read(addr, data, error);
    if (error !== 1'b0) fail($sformatf("%s read with pslverr %b", name, error));
    if (data !== expected) fail($sformatf("%s reads %h, expected %h", name, data, expected));
  endtask

  initial begin
    logic [31:0] status;
    logic error;

    // Idle inputs with reset asserted from the start
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    s_axis_tvalid = '0;
    s_axis_tdata = '0;
    s_axis_tuser = '0;
    s_axis_tlast = '0;
    awready = 1'b1;
    wready = 1'b1;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;

    // Reset from X. The first two cycles only load the flops.
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(posedge clk);
      #0.1;
      if (cycle >= 2 && raised_in_reset() != "")
        fail($sformatf("reset cycle %0d, not low:%s", cycle, raised_in_reset()));
      if (cycle >= 2 && unknown_outputs() != "")
        fail($sformatf("reset cycle %0d, unknown:%s", cycle, unknown_outputs()));
    end
    #0.2;
    rst_n = 1'b1;

    for (int cycle = 0; cycle < KNOWN_CYCLES; cycle++) begin
      @(posedge clk);
      #0.1;
      if (unknown_outputs() != "")
        fail($sformatf("unknown %0d cycles after reset:%s", cycle, unknown_outputs()));
    end

    // Identity and parameters of the layout build, and the block idle
    check_register(12'h000, ID, "ID");
    check_register(12'h004, VERSION, "VERSION");
    check_register(12'h008, PARAM0, "PARAM0");
    check_register(12'h00C, PARAM1, "PARAM1");
    check_register(12'h01C, PARAM2, "PARAM2");
    apb_read(12'h014, status, error);
    if (error !== 1'b0 || status[0] !== 1'b1)
      fail($sformatf("STATUS reads %h with pslverr %b, expected IDLE", status, error));
    if (unknown_outputs() != "") fail({"unknown after the reads:", unknown_outputs()});

    if (errors == 0) $display("PASS tb_top_gate");
    else $display("FAIL tb_top_gate: %0d errors", errors);
    $finish;
  end

endmodule
