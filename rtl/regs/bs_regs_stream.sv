// Registers of one stream: the shadow set and its two active banks, the arm, record and match
// ring indices, interrupts and statistics. The shadow set is copied into the bank of the new
// epoch on the edge where ingress takes the arm, and the bank of a draining epoch is never
// written.
module bs_regs_stream
  import bs_pkg::*;
  import bs_regs_pkg::*;
#(
    parameter int STREAM_ID   = 0,
    parameter int NUM_SOURCES = 8
) (
    input logic clk,
    input logic rst_n,

    // Register access, already decoded to this stream
    input  logic                  wr_en,
    input  logic [           7:0] wr_offset,
    input  logic [APB_DATA_W-1:0] wr_data,
    input  logic [APB_DATA_W-1:0] wr_mask,
    input  logic                  rd_en,
    input  logic [           7:0] rd_offset,
    output logic [APB_DATA_W-1:0] rd_data,

    // Settings
    output bs_cfg_t [        1:0] cfg,
    output logic                  arm_pending,
    input  logic                  epoch_switch,
    input  logic    [EPOCH_W-1:0] in_epoch,
    input  logic    [EPOCH_W-1:0] out_epoch,

    // Ring
    output logic                  cons_wr,
    output logic [RING_IDX_W-1:0] cons_wr_idx,
    output logic [   EPOCH_W-1:0] cons_wr_epoch,
    input  logic [RING_IDX_W-1:0] prod_idx,
    input  logic [RING_IDX_W-1:0] cons_idx,
    input  logic [   EPOCH_W-1:0] ring_epoch,

    // Match ring
    output logic                  match_cons_wr,
    output logic [RING_IDX_W-1:0] match_cons_wr_idx,
    output logic [   EPOCH_W-1:0] match_cons_wr_epoch,
    input  logic [RING_IDX_W-1:0] match_prod_idx,
    input  logic [RING_IDX_W-1:0] match_cons_idx,
    input  logic [   EPOCH_W-1:0] match_ring_epoch,
    input  logic [  RING_IDX_W:0] match_fill,
    input  logic                  match_full,

    // Events
    input bs_resolve_t [NUM_SOURCES-1:0] resolves,
    input logic                          wr_window,
    input logic                          wr_bus_error,
    input bs_iig_evt_t                   iig_evt,
    input logic                          det_overrun,
    input bs_adm_evt_t                   adm_evt,
    input logic        [     RESP_W-1:0] threshold,
    input logic                          frame_done,
    input logic                          ring_full_evt,
    input logic                          ring_thresh,
    input logic                          out_error,
    input logic                          match_written,
    input logic                          match_found,
    input logic                          match_not_stored,
    input logic                          match_drop_full,
    input logic                          match_drop_window,
    input logic                          match_drop_bus,
    input logic                          match_done,

    output logic irq
);

  localparam int FILL_W = RING_IDX_W + 1;

  bs_cfg_t                              shadow;
  logic                                 armed;
  logic                                 arm_write;
  logic    [     IRQ_W-1:0]             irq_status;
  logic    [     IRQ_W-1:0]             irq_enable;
  logic    [     IRQ_W-1:0]             irq_set;
  logic    [     ERR_W-1:0]             err_status;
  logic    [     ERR_W-1:0]             err_set;
  logic    [   EPOCH_W-1:0]             out_epoch_q;
  logic                                 bus_halted;
  logic    [RING_IDX_W-1:0]             prod_q;
  logic    [   EPOCH_W-1:0]             ring_epoch_q;
  logic    [RING_IDX_W-1:0]             final_idx;
  logic    [   EPOCH_W-1:0]             final_epoch;
  logic    [    FILL_W-1:0]             fill_diff;
  logic    [    FILL_W-1:0]             two_n_q;
  logic    [    FILL_W-1:0]             size_q;
  logic    [    FILL_W-1:0]             fill;
  logic                                 stat_clear;
  logic                                 snapshot;
  logic    [ NUM_STATS-1:0][STAT_W-1:0] stat_live;
  logic    [ NUM_STATS-1:0][STAT_W-1:0] stat_held;
  logic    [APB_DATA_W-1:0]             merged;
  logic    [          17:0]             action;
  logic    [RING_IDX_W-1:0]             out_records;

  // Shadow set as seen through the registers
  function automatic logic [APB_DATA_W-1:0] shadow_word(input bs_cfg_t c, input logic [7:0] offset);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    case (offset)
      SREG_CFG: word = {30'd0, c.upright, c.enable};
      SREG_SIZE: word = {4'd0, c.height, 4'd0, c.width};
      SREG_LINE_PERIOD: word = 32'(c.line_period);
      SREG_WEIGHT: word = 32'(c.weight);
      SREG_PTS: word = {c.max_pts, c.min_pts};
      SREG_GRID: word = {19'd0, c.grid_y, 3'd0, c.grid_x};
      SREG_TH_INIT: word = c.th_init;
      SREG_TH_MIN: word = c.th_min;
      SREG_TH_MAX: word = c.th_max;
      SREG_TH_GAIN: word = 32'(c.th_gain);
      SREG_RING_BASE_LO: word = {c.ring_base[31:4], 4'd0};
      SREG_RING_BASE_HI: word = 32'(c.ring_base[ADDR_W-1:32]);
      SREG_RING_SIZE: word = 32'(c.ring_records);
      SREG_RING_THRESH: word = 32'(c.ring_thresh);
      SREG_WIN_BASE_LO: word = c.win_base[31:0];
      SREG_WIN_BASE_HI: word = 32'(c.win_base[ADDR_W-1:32]);
      SREG_WIN_LIMIT_LO: word = c.win_limit[31:0];
      SREG_WIN_LIMIT_HI: word = 32'(c.win_limit[ADDR_W-1:32]);
      SREG_MATCH_CFG:
      word = {
        c.match_ratio,
        c.match_visit_max,
        c.match_radius,
        1'b0,
        c.match_shift,
        2'd0,
        c.match_sign,
        c.match_enable
      };
      SREG_MATCH_BASE_LO: word = {c.match_base[31:4], 4'd0};
      SREG_MATCH_BASE_HI: word = 32'(c.match_base[ADDR_W-1:32]);
      SREG_MATCH_SIZE: word = 32'(c.match_size);
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic bs_cfg_t shadow_update(input bs_cfg_t c, input logic [7:0] offset,
                                            input logic [APB_DATA_W-1:0] word,
                                            input logic [2:0] bytes_written);
    bs_cfg_t next;
    next = c;
    case (offset)
      SREG_CFG: begin
        next.enable  = word[0];
        next.upright = word[1];
      end
      SREG_SIZE: begin
        next.width  = word[POS_W-1:0];
        next.height = word[16+:POS_W];
      end
      SREG_LINE_PERIOD:   next.line_period = word[LINE_PERIOD_W-1:0];
      SREG_WEIGHT:        next.weight = word[WEIGHT_W-1:0];
      SREG_PTS: begin
        next.min_pts = word[PTS_W-1:0];
        next.max_pts = word[16+:PTS_W];
      end
      SREG_GRID: begin
        next.grid_x = word[GRID_W-1:0];
        next.grid_y = word[8+:GRID_W];
      end
      SREG_TH_INIT:       next.th_init = word;
      SREG_TH_MIN:        next.th_min = word;
      SREG_TH_MAX:        next.th_max = word;
      SREG_TH_GAIN:       next.th_gain = word[GAIN_W-1:0];
      SREG_RING_BASE_LO:  next.ring_base[31:0] = {word[31:4], 4'd0};
      SREG_RING_BASE_HI:  next.ring_base[ADDR_W-1:32] = word[ADDR_W-33:0];
      SREG_RING_SIZE:     next.ring_records = word[RING_IDX_W-1:0];
      SREG_RING_THRESH:   next.ring_thresh = word[RING_IDX_W-1:0];
      SREG_WIN_BASE_LO:   next.win_base[31:0] = word;
      SREG_WIN_BASE_HI:   next.win_base[ADDR_W-1:32] = word[ADDR_W-33:0];
      SREG_WIN_LIMIT_LO:  next.win_limit[31:0] = word;
      SREG_WIN_LIMIT_HI:  next.win_limit[ADDR_W-1:32] = word[ADDR_W-33:0];
      SREG_MATCH_CFG: begin
        next.match_enable    = word[0];
        next.match_sign      = word[1];
        next.match_shift     = word[4+:MATCH_SHIFT_W];
        next.match_radius    = word[8+:MATCH_RADIUS_W];
        next.match_visit_max = word[16+:MATCH_VISIT_W];
        next.match_ratio     = word[24+:MATCH_RATIO_W];

        // Only the fields of written bytes are clamped, so a field left at its reset
        // value of 0 by a partial write keeps reading 0.
        if (bytes_written[0] && (next.match_shift < MATCH_SHIFT_W'(MATCH_SHIFT_MIN))) begin
          next.match_shift = MATCH_SHIFT_W'(MATCH_SHIFT_MIN);
        end
        if (bytes_written[1] && (next.match_radius == '0)) begin
          next.match_radius = MATCH_RADIUS_W'(1);
        end
        if (bytes_written[2]) begin
          if (next.match_visit_max == '0) begin
            next.match_visit_max = MATCH_VISIT_W'(1);
          end else if (next.match_visit_max > MATCH_VISIT_W'(MATCH_VISIT_MAX)) begin
            next.match_visit_max = MATCH_VISIT_W'(MATCH_VISIT_MAX);
          end
        end
      end
      SREG_MATCH_BASE_LO: next.match_base[31:0] = {word[31:4], 4'd0};
      SREG_MATCH_BASE_HI: next.match_base[ADDR_W-1:32] = word[ADDR_W-33:0];
      SREG_MATCH_SIZE:    next.match_size = word[RING_IDX_W-1:0];
      default:            next = c;
    endcase
    return next;
  endfunction

  function automatic logic is_shadow(input logic [7:0] offset);
    return (offset <= SREG_WIN_LIMIT_HI)
        || ((offset >= SREG_MATCH_CFG) && (offset <= SREG_MATCH_SIZE));
  endfunction

  assign merged = (shadow_word(shadow, wr_offset) & ~wr_mask) | (wr_data & wr_mask);
  assign action = wr_data[17:0] & wr_mask[17:0];

  // Shadow set and active banks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow        <= '0;
      shadow.weight <= WEIGHT_W'(1);
      shadow.grid_x <= GRID_W'(1);
      shadow.grid_y <= GRID_W'(1);
      cfg           <= '0;
    end else begin
      if (wr_en && is_shadow(wr_offset)) begin
        shadow <= shadow_update(shadow, wr_offset, merged, {wr_mask[16], wr_mask[8], wr_mask[0]});
      end
      if (epoch_switch) begin
        cfg[~out_epoch[0]] <= shadow;
      end
    end
  end

  // Arm
  assign arm_write   = wr_en && (wr_offset == SREG_ARM) && action[0];
  assign arm_pending = armed && (in_epoch == out_epoch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
    end else if (arm_write) begin
      armed <= 1'b1;
    end else if (epoch_switch) begin
      armed <= 1'b0;
    end
  end

  // Consumer index
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cons_wr       <= 1'b0;
      cons_wr_idx   <= '0;
      cons_wr_epoch <= '0;
    end else begin
      cons_wr <= wr_en && (wr_offset == SREG_RING_CONS);
      if (wr_en && (wr_offset == SREG_RING_CONS)) begin
        cons_wr_idx   <= action[RING_IDX_W-1:0];
        cons_wr_epoch <= action[16+:EPOCH_W];
      end
    end
  end

  // Match consumer index
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_cons_wr       <= 1'b0;
      match_cons_wr_idx   <= '0;
      match_cons_wr_epoch <= '0;
    end else begin
      match_cons_wr <= wr_en && (wr_offset == SREG_MATCH_CONS);
      if (wr_en && (wr_offset == SREG_MATCH_CONS)) begin
        match_cons_wr_idx   <= action[RING_IDX_W-1:0];
        match_cons_wr_epoch <= action[16+:EPOCH_W];
      end
    end
  end

  // Final index of the previous ring, bus error halt, fill level
  assign out_records = cfg[out_epoch[0]].ring_records;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prod_q       <= '0;
      ring_epoch_q <= '0;
      final_idx    <= '0;
      final_epoch  <= '0;
      out_epoch_q  <= '0;
      bus_halted   <= 1'b0;
      fill_diff    <= '0;
      two_n_q      <= '0;
      size_q       <= '0;
      fill         <= '0;
    end else begin
      prod_q       <= prod_idx;
      ring_epoch_q <= ring_epoch;
      if (ring_epoch != ring_epoch_q) begin
        final_idx   <= prod_q;
        final_epoch <= ring_epoch_q;
      end

      out_epoch_q <= out_epoch;
      if (out_epoch != out_epoch_q) begin
        bus_halted <= 1'b0;
      end else if (wr_bus_error || match_drop_bus) begin
        bus_halted <= 1'b1;
      end

      fill_diff <= FILL_W'(prod_idx) - FILL_W'(cons_idx);
      two_n_q   <= {out_records, 1'b0};
      size_q    <= FILL_W'(out_records);
      fill      <= fill_diff[FILL_W-1] ? fill_diff + two_n_q : fill_diff;
    end
  end

  // Interrupts
  always_comb begin
    err_set = '0;
    err_set[ERR_INGRESS] = iig_evt.ingress_err;
    err_set[ERR_TIMING] = iig_evt.timing_err;
    err_set[ERR_OVERRUN] = det_overrun;
    err_set[ERR_WINDOW] = wr_window || match_drop_window;
    err_set[ERR_BUS] = wr_bus_error || match_drop_bus;
    irq_set = '0;
    irq_set[IRQ_FRAME_DONE] = frame_done;
    irq_set[IRQ_RING_THRESH] = ring_thresh;
    irq_set[IRQ_ERROR] = (err_set != '0) || out_error;
    irq_set[IRQ_MATCH_DONE] = match_done;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      err_status <= '0;
      irq        <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~((wr_en && (wr_offset == SREG_IRQ_STATUS)) ?
                                    action[IRQ_W-1:0] : '0)) | irq_set;
      err_status <= (err_status & ~((wr_en && (wr_offset == SREG_ERR_STATUS)) ?
                                    action[ERR_W-1:0] : '0)) | err_set;
      // Outside the shadow set, so merged does not cover it
      if (wr_en && (wr_offset == SREG_IRQ_ENABLE)) begin
        irq_enable <= (irq_enable & ~wr_mask[IRQ_W-1:0])
            | (wr_data[IRQ_W-1:0] & wr_mask[IRQ_W-1:0]);
      end
      irq <= (irq_status & irq_enable) != '0;
    end
  end

  // Statistics
  assign stat_clear = wr_en && (wr_offset == SREG_STAT_CLEAR) && action[0];
  assign snapshot   = rd_en && (rd_offset == SREG_STAT_FIRST);

  bs_regs_stats #(
      .STREAM_ID  (STREAM_ID),
      .NUM_SOURCES(NUM_SOURCES)
  ) u_stats (
      .clk              (clk),
      .rst_n            (rst_n),
      .resolves         (resolves),
      .adm_evt          (adm_evt),
      .iig_evt          (iig_evt),
      .det_overrun      (det_overrun),
      .ring_full_evt    (ring_full_evt),
      .frame_done       (frame_done),
      .match_written    (match_written),
      .match_found      (match_found),
      .match_not_stored (match_not_stored),
      .match_drop_full  (match_drop_full),
      .match_drop_window(match_drop_window),
      .match_drop_bus   (match_drop_bus),
      .clear            (stat_clear),
      .snapshot         (snapshot),
      .live             (stat_live),
      .held             (stat_held)
  );

  // Read data
  always_comb begin
    rd_data = '0;
    if (is_shadow(rd_offset)) begin
      rd_data = shadow_word(shadow, rd_offset);
    end else begin
      case (rd_offset)
        SREG_ARM: rd_data = 32'(armed);
        SREG_EPOCH: rd_data = {22'd0, out_epoch, 6'd0, in_epoch};
        SREG_RING_PROD: rd_data = {14'd0, ring_epoch, prod_idx};
        SREG_RING_CONS: rd_data = {14'd0, ring_epoch, cons_idx};
        SREG_RING_STATUS:
        rd_data = {6'd0, bus_halted, (size_q != '0) && (fill == size_q), 7'd0, fill};
        SREG_RING_FINAL: rd_data = {14'd0, final_epoch, final_idx};
        SREG_IRQ_STATUS: rd_data = 32'(irq_status);
        SREG_IRQ_ENABLE: rd_data = 32'(irq_enable);
        SREG_ERR_STATUS: rd_data = 32'(err_status);
        SREG_THRESHOLD: rd_data = threshold;
        SREG_MATCH_PROD: rd_data = {14'd0, match_ring_epoch, match_prod_idx};
        SREG_MATCH_CONS: rd_data = {14'd0, match_ring_epoch, match_cons_idx};
        SREG_MATCH_STATUS: rd_data = {7'd0, match_full, 7'd0, match_fill};
        default: begin
          for (int i = 0; i < NUM_STATS; i++) begin
            if (rd_offset == stat_offset(i)) begin
              rd_data = (i == STAT_CANDIDATES) ? stat_live[i] : stat_held[i];
            end
          end
        end
      endcase
    end
  end

endmodule
