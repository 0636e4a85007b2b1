// Read address generator of the descriptor unit. A few setup cycles turn the point into
// its scaled-grid position and the position of sample (0, 0); then one lane read per
// clock walks the rotated 24 x 24 grid row by row, stepping the 15-fraction-bit position
// by (2C, 2S) per column and (-2S, 2C) per row.
module bs_desc_addr
  import bs_pkg::*;
  import bs_desc_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,
    input  logic        [    COORD_W-1:0] start_x,
    input  logic        [    COORD_W-1:0] start_y,
    input  logic        [    SCALE_W-1:0] start_scale,
    input  logic signed [     TRIG_W-1:0] start_cos,
    input  logic signed [     TRIG_W-1:0] start_sin,
    output logic                          idle,
    output logic                          req_valid,
    output logic signed [SMP_COORD_W-1:0] req_u,
    output logic signed [SMP_COORD_W-1:0] req_v,
    output logic                          req_last
);
  localparam int DIV_W = GRID_DIV_W;
  localparam int RECIP_W = 27;
  localparam int RECIP_LO_W = 13;
  localparam int RECIP_HI_W = RECIP_W - RECIP_LO_W;
  localparam int PART_LO_W = DIV_W + RECIP_LO_W;
  localparam int PART_HI_W = DIV_W + RECIP_HI_W;
  localparam int QUOT_LSB = 26;
  localparam int HI_SPLIT = QUOT_LSB - RECIP_LO_W;
  // Grid origin at -1.0 cell, plus a half step for rounding to 2**-SMP_FRAC_W cell
  localparam int ORIGIN = (1 << DESC_ACC_SHIFT) * (1 << SMP_FRAC_W) - (1 << (DESC_ACC_SHIFT - 1));
  localparam int TRIG23_W = TRIG_W + 5;
  localparam int SETUP_LAST = DESC_SETUP_CYCLES - 2;
  localparam logic [DESC_POS_W-1:0] POS_LAST = DESC_POS_W'(DESC_GRID - 1);

  typedef enum logic [1:0] {
    ADDR_IDLE,
    ADDR_SETUP,
    ADDR_READ
  } addr_state_e;

  addr_state_e                          state;
  logic        [                   2:0] setup_count;
  logic        [        DESC_POS_W-1:0] row;
  logic        [        DESC_POS_W-1:0] col;

  // Setup pipeline
  logic        [             DIV_W-1:0] div_u;
  logic        [             DIV_W-1:0] div_v;
  logic        [           RECIP_W-1:0] recip;
  logic signed [          TRIG23_W-1:0] cos23;
  logic signed [          TRIG23_W-1:0] sin23;
  logic signed [        DESC_ACC_W-1:0] step_cos;
  logic signed [        DESC_ACC_W-1:0] step_sin;
  logic        [         PART_LO_W-1:0] part_lo_u;
  // Product bits above the quotient are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [         PART_HI_W-1:0] part_hi_u;
  logic        [         PART_LO_W-1:0] part_lo_v;
  logic        [         PART_HI_W-1:0] part_hi_v;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [        DESC_ACC_W-1:0] offset_u;
  logic signed [        DESC_ACC_W-1:0] offset_v;
  logic        [            QUOT_LSB:0] low_u;
  logic        [            QUOT_LSB:0] low_v;
  logic        [PART_LO_W-QUOT_LSB-1:0] top_lo_u;
  logic        [PART_LO_W-QUOT_LSB-1:0] top_lo_v;
  logic        [       SMP_COORD_W-1:0] top_hi_u;
  logic        [       SMP_COORD_W-1:0] top_hi_v;
  logic        [       SMP_COORD_W-1:0] quot_u;
  logic        [       SMP_COORD_W-1:0] quot_v;

  // Position registers
  logic signed [        DESC_ACC_W-1:0] row_u;
  logic signed [        DESC_ACC_W-1:0] row_v;
  logic signed [        DESC_ACC_W-1:0] cur_u;
  logic signed [        DESC_ACC_W-1:0] cur_v;

  function automatic logic [RECIP_W-1:0] scale_recip(input logic [SCALE_W-1:0] scale);
    case (scale)
      2'd0: return 27'd33554432;
      2'd1: return 27'd22369622;
      2'd2: return 27'd16777216;
      default: return 27'd13421773;
    endcase
  endfunction

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ADDR_IDLE;
      setup_count <= '0;
      row <= '0;
      col <= '0;
    end else begin
      unique case (state)
        ADDR_IDLE: begin
          if (start) begin
            state <= ADDR_SETUP;
            setup_count <= '0;
          end
        end
        ADDR_SETUP: begin
          setup_count <= setup_count + 3'd1;
          if (setup_count == 3'(SETUP_LAST)) begin
            state <= ADDR_READ;
            row   <= '0;
            col   <= '0;
          end
        end
        ADDR_READ: begin
          if (col == POS_LAST) begin
            col <= '0;
            row <= row + 1'b1;
            if (row == POS_LAST) state <= ADDR_IDLE;
          end else begin
            col <= col + 1'b1;
          end
        end
        default: state <= ADDR_IDLE;
      endcase
    end
  end

  // Stage 1: dividends of bs_to_grid, trig multiples
  always_ff @(posedge clk) begin
    if (start) begin
      div_u <= {17'(start_x) + 17'd8, (SMP_FRAC_W - COORD_FRAC_W)'(0)};
      div_v <= {17'(start_y) + 17'd8, (SMP_FRAC_W - COORD_FRAC_W)'(0)};
      recip <= scale_recip(start_scale);
      cos23 <= TRIG23_W'(start_cos) * TRIG23_W'(23);
      sin23 <= TRIG23_W'(start_sin) * TRIG23_W'(23);
      step_cos <= DESC_ACC_W'(start_cos) <<< 1;
      step_sin <= DESC_ACC_W'(start_sin) <<< 1;
    end
  end

  // Stage 2: partial products of the reciprocal multiply, offset of sample (0, 0)
  always_ff @(posedge clk) begin
    part_lo_u <= PART_LO_W'(div_u) * PART_LO_W'(recip[RECIP_LO_W-1:0]);
    part_hi_u <= PART_HI_W'(div_u) * PART_HI_W'(recip[RECIP_W-1:RECIP_LO_W]);
    part_lo_v <= PART_LO_W'(div_v) * PART_LO_W'(recip[RECIP_LO_W-1:0]);
    part_hi_v <= PART_HI_W'(div_v) * PART_HI_W'(recip[RECIP_W-1:RECIP_LO_W]);
    offset_u  <= DESC_ACC_W'(sin23) - DESC_ACC_W'(cos23) - DESC_ACC_W'(ORIGIN);
    offset_v  <= -DESC_ACC_W'(sin23) - DESC_ACC_W'(cos23) - DESC_ACC_W'(ORIGIN);
  end

  // Stage 3: low half of the product sum
  always_ff @(posedge clk) begin
    low_u <= {1'b0, part_lo_u[QUOT_LSB-1:0]} + {1'b0, part_hi_u[HI_SPLIT-1:0], RECIP_LO_W'(0)};
    low_v <= {1'b0, part_lo_v[QUOT_LSB-1:0]} + {1'b0, part_hi_v[HI_SPLIT-1:0], RECIP_LO_W'(0)};
    top_lo_u <= part_lo_u[PART_LO_W-1:QUOT_LSB];
    top_lo_v <= part_lo_v[PART_LO_W-1:QUOT_LSB];
    top_hi_u <= part_hi_u[HI_SPLIT+SMP_COORD_W-1:HI_SPLIT];
    top_hi_v <= part_hi_v[HI_SPLIT+SMP_COORD_W-1:HI_SPLIT];
  end

  // Stage 4: quotient, the product bits from QUOT_LSB up
  always_ff @(posedge clk) begin
    quot_u <= top_hi_u + SMP_COORD_W'(top_lo_u) + SMP_COORD_W'(low_u[QUOT_LSB]);
    quot_v <= top_hi_v + SMP_COORD_W'(top_lo_v) + SMP_COORD_W'(low_v[QUOT_LSB]);
  end

  // Grid walk
  always_ff @(posedge clk) begin
    if (state == ADDR_SETUP) begin
      row_u <= $signed({1'b0, quot_u, DESC_ACC_SHIFT'(0)}) + offset_u;
      row_v <= $signed({1'b0, quot_v, DESC_ACC_SHIFT'(0)}) + offset_v;
      cur_u <= $signed({1'b0, quot_u, DESC_ACC_SHIFT'(0)}) + offset_u;
      cur_v <= $signed({1'b0, quot_v, DESC_ACC_SHIFT'(0)}) + offset_v;
    end else if (state == ADDR_READ) begin
      if (col == POS_LAST) begin
        row_u <= row_u - step_sin;
        row_v <= row_v + step_cos;
        cur_u <= row_u - step_sin;
        cur_v <= row_v + step_cos;
      end else begin
        cur_u <= cur_u + step_cos;
        cur_v <= cur_v + step_sin;
      end
    end
  end

  assign idle = (state == ADDR_IDLE);
  assign req_valid = (state == ADDR_READ);
  assign req_u = cur_u[DESC_ACC_SHIFT+SMP_COORD_W-1:DESC_ACC_SHIFT];
  assign req_v = cur_v[DESC_ACC_SHIFT+SMP_COORD_W-1:DESC_ACC_SHIFT];
  assign req_last = (state == ADDR_READ) && (row == POS_LAST) && (col == POS_LAST);
endmodule
