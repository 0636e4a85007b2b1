// Directed test of the synthesized register file in Icarus, full size or layout build.
// The netlist starts from X, and every control output must be known once reset ends.
`timescale 1ns / 1ps
module tb_regs_gate;
  import bs_pkg::*;

`ifdef BS_GATE_LAYOUT
  localparam int NUM_STREAMS = 2;
  localparam int NUM_ENGINES = 1;
  localparam int DET_LANES = 1;
  localparam int STREAM = 1;
`else
  localparam int NUM_STREAMS = 4;
  localparam int NUM_ENGINES = 3;
  localparam int DET_LANES = 2;
  localparam int STREAM = 2;
`endif
  localparam logic [11:0] STREAM_BASE = 12'(16'h100 * (STREAM + 1));

  logic                                               clk = 1'b0;
  logic                                               rst_n;
  logic                                               psel;
  logic                                               penable;
  logic                                               pwrite;
  logic        [            11:0]                     paddr;
  logic        [            31:0]                     pwdata;
  logic        [             3:0]                     pstrb;
  logic        [             2:0]                     pprot;
  logic        [            31:0]                     prdata;
  logic                                               pready;
  logic                                               pslverr;
  bs_cfg_t     [NUM_STREAMS-1:0][                1:0] cfg;
  logic        [NUM_STREAMS-1:0]                      arm_pending;
  logic        [NUM_STREAMS-1:0]                      epoch_switch;
  logic        [NUM_STREAMS-1:0][        EPOCH_W-1:0] in_epoch;
  logic        [NUM_STREAMS-1:0][        EPOCH_W-1:0] out_epoch;
  logic                                               halt;
  logic        [NUM_STREAMS-1:0]                      cons_wr;
  logic        [NUM_STREAMS-1:0][     RING_IDX_W-1:0] cons_wr_idx;
  logic        [NUM_STREAMS-1:0][        EPOCH_W-1:0] cons_wr_epoch;
  logic        [NUM_STREAMS-1:0][     RING_IDX_W-1:0] prod_idx;
  logic        [NUM_STREAMS-1:0][     RING_IDX_W-1:0] cons_idx;
  logic        [NUM_STREAMS-1:0][        EPOCH_W-1:0] ring_epoch;
  bs_iig_evt_t [NUM_STREAMS-1:0]                      iig_evt;
  logic        [NUM_STREAMS-1:0]                      det_overrun;
  bs_adm_evt_t [NUM_STREAMS-1:0]                      adm_evt;
  logic        [NUM_STREAMS-1:0][         RESP_W-1:0] threshold;
  bs_resolve_t [NUM_STREAMS-1:0]                      sched_resolve;
  bs_resolve_t [NUM_ENGINES-1:0]                      eng_resolve;
  bs_resolve_t                                        wr_resolve;
  logic        [NUM_STREAMS-1:0]                      frame_done;
  logic        [NUM_STREAMS-1:0]                      ring_full_evt;
  logic        [NUM_STREAMS-1:0]                      ring_thresh;
  logic        [NUM_STREAMS-1:0]                      out_error;
  logic        [NUM_ENGINES-1:0]                      eng_busy;
  logic        [NUM_STREAMS-1:0]                      irq;
  logic        [MAX_STREAMS-1:0]                      match_cons_wr;
  logic        [MAX_STREAMS*RING_IDX_W-1:0]           match_cons_wr_idx;
  logic        [NUM_STREAMS-1:0]                      match_done;

  always #1.1765 clk = !clk;

`ifdef BS_GATE_RTL
  bs_regs_flat dut (
`else
  bs_regs dut (
`endif
      .clk                  (clk),
      .rst_n                (rst_n),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .paddr                (paddr),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .pprot                (pprot),
      .prdata               (prdata),
      .pready               (pready),
      .pslverr              (pslverr),
      .cfg                  (cfg),
      .arm_pending          (arm_pending),
      .epoch_switch         (epoch_switch),
      .in_epoch             (in_epoch),
      .out_epoch            (out_epoch),
      .halt                 (halt),
      .sched_idle           (1'b1),
      .wr_idle              (1'b1),
      .cons_wr              (cons_wr),
      .cons_wr_idx          (cons_wr_idx),
      .cons_wr_epoch        (cons_wr_epoch),
      .prod_idx             (prod_idx),
      .cons_idx             (cons_idx),
      .ring_epoch           (ring_epoch),
      .iig_evt              (iig_evt),
      .det_overrun          (det_overrun),
      .adm_evt              (adm_evt),
      .threshold            (threshold),
      .sched_resolve        (sched_resolve),
      .eng_resolve          (eng_resolve),
      .wr_resolve           (wr_resolve),
      .frame_done           (frame_done),
      .ring_full_evt        (ring_full_evt),
      .ring_thresh          (ring_thresh),
      .out_error            (out_error),
      .eng_busy             (eng_busy),
      .irq                  (irq),
      .\mring.cons_wr       (match_cons_wr),
      .\mring.cons_wr_idx   (match_cons_wr_idx),
      .\mring.cons_wr_epoch (),
      .\mring.prod_idx      ('0),
      .\mring.cons_idx      ('0),
      .\mring.ring_epoch    ('0),
      .\mring.fill          ('0),
      .\mring.full          ('0),
      .\mring.written       ('0),
      .\mring.found         ('0),
      .\mring.drop_full     ('0),
      .\mring.drop_window   ('0),
      .\mring.drop_bus      ('0),
      .match_idle           (1'b1),
      .match_not_stored     ('0),
      .match_done           (match_done)
  );

  int errors = 0;

  task automatic fail(input string what);
    $display("ERROR %0t: %s", $time, what);
    errors++;
  endtask

  // Control outputs, which must be known whenever reset is not asserted
  function automatic string unknown_outputs();
    string names = "";
    if ($isunknown(pready)) names = {names, " pready"};
    if ($isunknown(pslverr)) names = {names, " pslverr"};
    if ($isunknown(cfg)) names = {names, " cfg"};
    if ($isunknown(arm_pending)) names = {names, " arm_pending"};
    if ($isunknown(halt)) names = {names, " halt"};
    if ($isunknown(cons_wr)) names = {names, " cons_wr"};
    if ($isunknown(match_cons_wr)) names = {names, " mring.cons_wr"};
    if ($isunknown(irq)) names = {names, " irq"};
    return names;
  endfunction

  // One APB4 transfer, with the read data and error of its completion
  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output logic error);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    pstrb <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;

    // The completion is read 0.1 ns after the edge before the one that takes it, because
    // at that edge the netlist's flops may already have moved pready and prdata
    #0.1;
    while (pready !== 1'b1) begin
      @(posedge clk);
      #0.1;
    end
    rdata = prdata;
    error = pslverr;
    @(posedge clk);

    // One idle cycle, so that the next transfer's setup is not a second assignment to psel
    // and penable in this time step, which Verilator 5.052 resolves in the wrong order
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value,
                             input logic error_exp);
    logic [31:0] rdata;
    logic        error;
    apb(1'b0, addr, '0, rdata, error);
    if (rdata !== value || error !== error_exp) begin
      fail($sformatf("read %h: %h pslverr %b, expected %h pslverr %b", addr, rdata, error, value,
                     error_exp));
    end
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] value, input logic error_exp);
    logic [31:0] rdata;
    logic        error;
    apb(1'b1, addr, value, rdata, error);
    if (error !== error_exp) begin
      fail($sformatf("write %h: pslverr %b", addr, error));
    end
  endtask

  initial begin
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    epoch_switch = '0;
    in_epoch = '0;
    out_epoch = '0;
    prod_idx = '0;
    cons_idx = '0;
    ring_epoch = '0;
    iig_evt = '0;
    det_overrun = '0;
    adm_evt = '0;
    threshold = '0;
    sched_resolve = '0;
    eng_resolve = '0;
    wr_resolve = '0;
    frame_done = '0;
    ring_full_evt = '0;
    ring_thresh = '0;
    out_error = '0;
    eng_busy = '0;
    match_done = '0;

    // Reset from X
    repeat (10) @(posedge clk);
    #0.1;
    if (pready !== 1'b0) begin
      fail("pready not low in reset");
    end
    rst_n = 1'b1;
    for (int cycle = 0; cycle < 20; cycle++) begin
      @(posedge clk);
      #0.1;
      if (unknown_outputs() != "") begin
        fail($sformatf("unknown %0d cycles after reset:%s", cycle, unknown_outputs()));
      end
    end

    // Identity, shadow registers of the last stream, write-only and unmapped registers
    expect_read(12'h000, 32'h4253_5246, 1'b0);
    expect_read(12'h004, 32'h0001_0001, 1'b0);
    expect_read(12'h008, {8'd0, 8'd64, 4'd0, 2'(DET_LANES), 1'b1, 1'b1, 4'(NUM_ENGINES),
                          4'(NUM_STREAMS)}, 1'b0);
    expect_read(STREAM_BASE + 12'h00C, 32'd1, 1'b0);
    expect_read(STREAM_BASE + 12'h014, 32'h0000_0101, 1'b0);
    write(STREAM_BASE + 12'h038, 32'hDEAD_BEEF, 1'b0);
    write(STREAM_BASE + 12'h03C, 32'hFFFF_FF84, 1'b0);
    write(STREAM_BASE + 12'h040, 32'h1234_5679, 1'b0);
    write(STREAM_BASE + 12'h028, 32'h8765_432F, 1'b0);
    expect_read(STREAM_BASE + 12'h038, 32'hDEAD_BEEF, 1'b0);
    expect_read(STREAM_BASE + 12'h03C, 32'h0000_0084, 1'b0);
    expect_read(STREAM_BASE + 12'h040, 32'h1234_5679, 1'b0);
    expect_read(STREAM_BASE + 12'h028, 32'h8765_4320, 1'b0);
    write(STREAM_BASE + 12'h07C, 32'd1, 1'b0);
    expect_read(STREAM_BASE + 12'h07C, 32'd0, 1'b0);
    expect_read(12'h0FC, 32'd0, 1'b1);
    write(12'h000, 32'd5, 1'b1);

    // Match settings are clamped on write, the match consumer index goes to the writer
    write(STREAM_BASE + 12'h0C4, 32'hA4C8_0013, 1'b0);
    expect_read(STREAM_BASE + 12'h0C4, 32'hA480_0153, 1'b0);
    expect_read(STREAM_BASE + 12'h0E0, 32'd0, 1'b1);
    expect_read(STREAM_BASE + 12'h0FC, 32'd0, 1'b1);
    fork
      write(STREAM_BASE + 12'h0D8, 32'h0002_0123, 1'b0);
      begin
        while (match_cons_wr[STREAM] !== 1'b1) @(posedge clk);
        #0.1;
        if (match_cons_wr_idx[16*STREAM+:16] !== 16'h0123) begin
          fail($sformatf("match consumer index %h", match_cons_wr_idx[16*STREAM+:16]));
        end
      end
    join

    // Arm the last stream and take the arm at a start of frame
    write(STREAM_BASE + 12'h048, 32'd1, 1'b0);
    @(posedge clk);
    #0.1;
    if (arm_pending[STREAM] !== 1'b1) begin
      fail("arm not pending");
    end
    @(posedge clk);
    epoch_switch[STREAM] <= 1'b1;
    @(posedge clk);
    epoch_switch[STREAM] <= 1'b0;
    in_epoch[STREAM] <= 2'd1;
    @(posedge clk);
    #0.1;
    if (cfg[STREAM][1].win_base !== 40'h84_DEAD_BEEF
        || cfg[STREAM][1].win_limit !== 40'h00_1234_5679
        || cfg[STREAM][1].ring_base !== 40'h00_8765_4320) begin
      fail($sformatf("bank 1 of stream %0d: window %h to %h, ring %h", STREAM,
                     cfg[STREAM][1].win_base, cfg[STREAM][1].win_limit,
                     cfg[STREAM][1].ring_base));
    end
    if (unknown_outputs() != "") begin
      fail({"unknown at the end:", unknown_outputs()});
    end

    if (errors == 0) begin
      $display("PASS tb_regs_gate");
    end else begin
      $display("FAIL tb_regs_gate: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #100000;
    $display("FAIL tb_regs_gate: time-out");
    $finish;
  end

endmodule
