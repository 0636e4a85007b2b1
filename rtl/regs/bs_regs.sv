// APB4 register file. The address is decoded and the read data taken in the setup phase,
// so the access phase only returns registered data, and writes land on the edge that ends
// the access phase. Stream blocks sit at 0x100 * (k + 1) and hold the shadow sets, rings,
// interrupts and statistics of their stream.
module bs_regs
  import bs_pkg::*;
  import bs_regs_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int NUM_ENGINES = 3,
    parameter int MAX_WIDTH   = 1280,
    parameter int MAX_HEIGHT  = 800,
    parameter bit ORIENT_EN   = 1'b1,
    parameter bit OCTAVE2_EN  = 1'b1,
    parameter int DET_LANES   = 2,
    parameter int QUEUE_DEPTH = 16,
    parameter int MATCH_PTS   = 2560
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              psel,
    input  logic                                              penable,
    input  logic                                              pwrite,
    // Byte address bits 1:0 and the protection type have no effect
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [ APB_ADDR_W-1:0]                 paddr,
    input  logic            [ APB_DATA_W-1:0]                 pwdata,
    input  logic            [            3:0]                 pstrb,
    input  logic            [            2:0]                 pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            [ APB_DATA_W-1:0]                 prdata,
    output logic                                              pready,
    output logic                                              pslverr,
    output bs_cfg_t         [NUM_STREAMS-1:0][           1:0] cfg,
    output logic            [NUM_STREAMS-1:0]                 arm_pending,
    input  logic            [NUM_STREAMS-1:0]                 epoch_switch,
    input  logic            [NUM_STREAMS-1:0][   EPOCH_W-1:0] in_epoch,
    input  logic            [NUM_STREAMS-1:0][   EPOCH_W-1:0] out_epoch,
    output logic                                              halt,
    input  logic                                              sched_idle,
    input  logic                                              wr_idle,
    output logic            [NUM_STREAMS-1:0]                 cons_wr,
    output logic            [NUM_STREAMS-1:0][RING_IDX_W-1:0] cons_wr_idx,
    output logic            [NUM_STREAMS-1:0][   EPOCH_W-1:0] cons_wr_epoch,
    input  logic            [NUM_STREAMS-1:0][RING_IDX_W-1:0] prod_idx,
    input  logic            [NUM_STREAMS-1:0][RING_IDX_W-1:0] cons_idx,
    input  logic            [NUM_STREAMS-1:0][   EPOCH_W-1:0] ring_epoch,
    input  bs_iig_evt_t     [NUM_STREAMS-1:0]                 iig_evt,
    input  logic            [NUM_STREAMS-1:0]                 det_overrun,
    input  bs_adm_evt_t     [NUM_STREAMS-1:0]                 adm_evt,
    input  logic            [NUM_STREAMS-1:0][    RESP_W-1:0] threshold,
    input  bs_resolve_t     [NUM_STREAMS-1:0]                 sched_resolve,
    input  bs_resolve_t     [NUM_ENGINES-1:0]                 eng_resolve,
    input  bs_resolve_t                                       wr_resolve,
    input  logic            [NUM_STREAMS-1:0]                 frame_done,
    input  logic            [NUM_STREAMS-1:0]                 ring_full_evt,
    input  logic            [NUM_STREAMS-1:0]                 ring_thresh,
    input  logic            [NUM_STREAMS-1:0]                 out_error,
    input  logic            [NUM_ENGINES-1:0]                 eng_busy,
    output logic            [NUM_STREAMS-1:0]                 irq,
           bs_mring_if.regs                                   mring,
    input  logic                                              match_idle,
    input  logic            [NUM_STREAMS-1:0]                 match_not_stored,
    input  logic            [NUM_STREAMS-1:0]                 match_done
);

  localparam int NUM_SOURCES = NUM_STREAMS + NUM_ENGINES + 1;
  localparam int BLOCK_W = 4;

  typedef enum logic [1:0] {
    ACC_UNMAPPED,
    ACC_READ_ONLY,
    ACC_WRITABLE
  } access_e;

  logic                                          ready_q;
  logic                                          setup;
  logic                                          access;
  logic                                          done;
  logic        [    BLOCK_W-1:0]                 sel_block;
  logic        [            7:0]                 sel_offset;
  access_e                                       sel_access;
  access_e                                       acc_access;
  logic        [    BLOCK_W-1:0]                 acc_block;
  logic        [            7:0]                 acc_offset;
  logic        [ APB_DATA_W-1:0]                 read_word;
  logic        [ APB_DATA_W-1:0]                 wr_mask;
  logic                                          wr_ok;

  logic                                          ctrl_halt;
  logic                                          status_idle;
  logic        [           31:0]                 cycles;
  logic        [NUM_ENGINES-1:0]                 busy_q;
  logic        [NUM_ENGINES-1:0][          31:0] busy_live;
  logic        [NUM_ENGINES-1:0][          31:0] busy_held;
  logic                                          busy_snapshot;

  bs_resolve_t [NUM_SOURCES-1:0]                 resolves;
  logic        [NUM_STREAMS-1:0][APB_DATA_W-1:0] stream_rd;

  // No transfer completes while rst_n is low, even on the edge that starts the reset
  assign pready = ready_q && rst_n;

  // Transfer phases
  assign setup = psel && !(penable && pready);
  assign access = psel && penable;
  assign done = access && pready;

  // Address decode
  assign sel_block = paddr[11:8];
  assign sel_offset = {paddr[7:2], 2'b00};

  function automatic access_e stream_access(input logic [7:0] offset);
    access_e kind;
    kind = ACC_UNMAPPED;
    if (offset <= SREG_ARM || offset == SREG_RING_CONS || offset == SREG_IRQ_STATUS
        || offset == SREG_IRQ_ENABLE || offset == SREG_ERR_STATUS
        || offset == SREG_STAT_CLEAR
        || (offset >= SREG_MATCH_CFG && offset <= SREG_MATCH_SIZE)
        || offset == SREG_MATCH_CONS) begin
      kind = ACC_WRITABLE;
    end else if (offset == SREG_EPOCH || offset == SREG_RING_PROD
                 || offset == SREG_RING_STATUS || offset == SREG_RING_FINAL
                 || offset == SREG_THRESHOLD || offset == SREG_MATCH_PROD
                 || offset == SREG_MATCH_STATUS) begin
      kind = ACC_READ_ONLY;
    end
    for (int i = 0; i < NUM_STATS; i++) begin
      if (offset == stat_offset(i)) begin
        kind = ACC_READ_ONLY;
      end
    end
    return kind;
  endfunction

  function automatic access_e global_access(input logic [7:0] offset);
    access_e kind;
    kind = ACC_UNMAPPED;
    if (offset == REG_CTRL[7:0]) begin
      kind = ACC_WRITABLE;
    end else if (offset <= REG_PARAM2[7:0]
                 || (offset >= REG_ENG_BUSY[7:0]
                     && offset < REG_ENG_BUSY[7:0] + 8'(4 * NUM_ENGINES))) begin
      kind = ACC_READ_ONLY;
    end
    return kind;
  endfunction

  always_comb begin
    if (sel_block == '0) begin
      sel_access = global_access(sel_offset);
    end else if (32'(sel_block) <= NUM_STREAMS) begin
      sel_access = stream_access(sel_offset);
    end else begin
      sel_access = ACC_UNMAPPED;
    end
  end

  // Read data of the setup phase
  always_comb begin
    read_word = '0;
    if (sel_block == '0) begin
      case (sel_offset)
        REG_ID[7:0]: read_word = BS_ID;
        REG_VERSION[7:0]: read_word = BS_VERSION;
        REG_PARAM0[7:0]:
        read_word = {
          8'd0,
          8'(QUEUE_DEPTH),
          4'd0,
          2'(DET_LANES),
          OCTAVE2_EN,
          ORIENT_EN,
          4'(NUM_ENGINES),
          4'(NUM_STREAMS)
        };
        REG_PARAM1[7:0]: read_word = {16'(MAX_HEIGHT), 16'(MAX_WIDTH)};
        REG_PARAM2[7:0]: read_word = 32'(16'(MATCH_PTS));
        REG_CTRL[7:0]: read_word = 32'(ctrl_halt);
        REG_STATUS[7:0]: read_word = 32'(status_idle);
        REG_CYCLES[7:0]: read_word = cycles;
        default: begin
          for (int e = 0; e < NUM_ENGINES; e++) begin
            if (sel_offset == REG_ENG_BUSY[7:0] + 8'(4 * e)) begin
              read_word = busy_held[e];
            end
          end
        end
      endcase
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (32'(sel_block) == k + 1) begin
          read_word = stream_rd[k];
        end
      end
    end
    if (sel_access == ACC_UNMAPPED) begin
      read_word = '0;
    end
  end

  // Registered response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q    <= 1'b0;
      prdata     <= '0;
      acc_access <= ACC_UNMAPPED;
      acc_block  <= '0;
      acc_offset <= '0;
    end else begin
      ready_q <= 1'b1;
      if (setup) begin
        prdata     <= pwrite ? '0 : read_word;
        acc_access <= sel_access;
        acc_block  <= sel_block;
        acc_offset <= sel_offset;
      end
    end
  end

  assign pslverr = done && ((acc_access == ACC_UNMAPPED)
                              || (pwrite && (acc_access == ACC_READ_ONLY)));

  assign wr_ok = done && pwrite && (acc_access == ACC_WRITABLE);

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wr_mask[8*b+:8] = {8{pstrb[b]}};
    end
  end

  // Global control, cycle and busy counters
  assign busy_snapshot = setup && !pwrite && (sel_block == '0) && (sel_offset == REG_CYCLES[7:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_halt   <= 1'b0;
      status_idle <= 1'b0;
      cycles      <= '0;
      busy_q      <= '0;
      busy_live   <= '0;
      busy_held   <= '0;
    end else begin
      if (wr_ok && (acc_block == '0) && (acc_offset == REG_CTRL[7:0]) && pstrb[0]) begin
        ctrl_halt <= pwdata[0];
      end
      status_idle <= sched_idle && wr_idle && match_idle;
      cycles <= cycles + 1'b1;
      busy_q <= eng_busy;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        busy_live[e] <= busy_live[e] + 32'(busy_q[e]);
      end
      if (busy_snapshot) begin
        busy_held <= busy_live;
      end
    end
  end

  assign halt = ctrl_halt;

  // Streams
  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      resolves[k] = sched_resolve[k];
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      resolves[NUM_STREAMS+e] = eng_resolve[e];
    end
    resolves[NUM_SOURCES-1] = wr_resolve;
  end

  // Match ring places of streams that are not built
  for (genvar k = NUM_STREAMS; k < MAX_STREAMS; k++) begin : g_absent
    /* verilator lint_off UNUSEDSIGNAL */
    logic absent_unused;
    /* verilator lint_on UNUSEDSIGNAL */
    assign absent_unused = ^{mring.prod_idx[k], mring.cons_idx[k], mring.ring_epoch[k],
                             mring.fill[k], mring.full[k], mring.written[k], mring.found[k],
                             mring.drop_full[k], mring.drop_window[k], mring.drop_bus[k]};
    assign mring.cons_wr[k] = 1'b0;
    assign mring.cons_wr_idx[k] = '0;
    assign mring.cons_wr_epoch[k] = '0;
  end

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_stream
    bs_regs_stream #(
        .STREAM_ID  (k),
        .NUM_SOURCES(NUM_SOURCES)
    ) u_stream (
        .clk(clk),
        .rst_n(rst_n),
        .wr_en(wr_ok && (32'(acc_block) == k + 1)),
        .wr_offset(acc_offset),
        .wr_data(pwdata),
        .wr_mask(wr_mask),
        .rd_en(setup && !pwrite && (32'(sel_block) == k + 1)),
        .rd_offset(sel_offset),
        .rd_data(stream_rd[k]),
        .cfg(cfg[k]),
        .arm_pending(arm_pending[k]),
        .epoch_switch(epoch_switch[k]),
        .in_epoch(in_epoch[k]),
        .out_epoch(out_epoch[k]),
        .cons_wr(cons_wr[k]),
        .cons_wr_idx(cons_wr_idx[k]),
        .cons_wr_epoch(cons_wr_epoch[k]),
        .prod_idx(prod_idx[k]),
        .cons_idx(cons_idx[k]),
        .ring_epoch(ring_epoch[k]),
        .match_cons_wr(mring.cons_wr[k]),
        .match_cons_wr_idx(mring.cons_wr_idx[k]),
        .match_cons_wr_epoch(mring.cons_wr_epoch[k]),
        .match_prod_idx(mring.prod_idx[k]),
        .match_cons_idx(mring.cons_idx[k]),
        .match_ring_epoch(mring.ring_epoch[k]),
        .match_fill(mring.fill[k]),
        .match_full(mring.full[k]),
        .resolves(resolves),
        .wr_window    (wr_resolve.valid && (32'(wr_resolve.stream) == k)
                       && (wr_resolve.reason == RSN_WINDOW)),
        .wr_bus_error (wr_resolve.valid && (32'(wr_resolve.stream) == k)
                       && (wr_resolve.reason == RSN_BUS_ERROR)),
        .iig_evt(iig_evt[k]),
        .det_overrun(det_overrun[k]),
        .adm_evt(adm_evt[k]),
        .threshold(threshold[k]),
        .frame_done(frame_done[k]),
        .ring_full_evt(ring_full_evt[k]),
        .ring_thresh(ring_thresh[k]),
        .out_error(out_error[k]),
        .match_written(mring.written[k]),
        .match_found(mring.found[k]),
        .match_not_stored(match_not_stored[k]),
        .match_drop_full(mring.drop_full[k]),
        .match_drop_window(mring.drop_window[k]),
        .match_drop_bus(mring.drop_bus[k]),
        .match_done(match_done[k]),
        .irq(irq[k])
    );
  end

endmodule
