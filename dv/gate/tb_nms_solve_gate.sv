// Halves of the sub-pixel solve, netlist against RTL (BS_GATE_QUOT selects the second)
`timescale 1ns / 1ps
module tb_nms_solve_gate;
  localparam int ENT_W = 401;
  localparam int META_W = 73;
  localparam int POS_W = 12;
  localparam int COORD_W = 16;
  localparam int SIGMA_W = 16;
  localparam int V_W = 16;
  localparam int P_W = 32;
  localparam int CYCLES = 3000;
  localparam int RESET_AGAIN = 1500;
  // The halves keep no state besides their pipeline, and the inputs are always known,
  // so every output bit is compared once the pipeline has filled
  localparam int FILLED = 40;
`ifdef BS_GATE_QUOT
  localparam int STIM_W = 2 + META_W + 2 * POS_W + 12 * P_W;
  localparam int RESULT_W = 2 + META_W + 2 * COORD_W + SIGMA_W;
  localparam int NUM_FIELDS = 6;
`else
  localparam int STIM_W = 2 + ENT_W;
  localparam int RESULT_W = 1 + META_W + 2 * POS_W + 12 * P_W;
  localparam int NUM_FIELDS = 6;
`endif
  localparam logic [RESULT_W-1:0] CONTROL = {1'b1, {(RESULT_W - 1) {1'b0}}};
  localparam logic [RESULT_W-1:0] VALID = CONTROL;

  logic clk;
  logic rst_n;

`ifdef BS_GATE_QUOT
  logic                        in_valid;
  logic [ META_W-1:0]          in_meta;
  logic [  POS_W-1:0]          in_x;
  logic [  POS_W-1:0]          in_y;
  logic [        2:0][P_W-1:0] in_det_prod;
  logic [   2:0][2:0][P_W-1:0] in_num_prod;
  logic                        out_valid;
  logic [ META_W-1:0]          out_meta;
  logic                        out_accept;
  logic [COORD_W-1:0]          out_x;
  logic [COORD_W-1:0]          out_y;
  logic [SIGMA_W-1:0]          out_sigma;

  bs_nms_solve_quot dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_meta   (in_meta),
      .in_x      (in_x),
      .in_y      (in_y),
      .in_det_prod(in_det_prod),
      .in_num_prod(in_num_prod),
      .out_valid (out_valid),
      .out_meta  (out_meta),
      .out_accept(out_accept),
      .out_x     (out_x),
      .out_y     (out_y),
      .out_sigma (out_sigma)
  );

  `define BS_GATE_BENCH "tb_nms_solve_gate"
  `define BS_GATE_INPUTS {rst_n, in_valid, in_meta, in_x, in_y, in_det_prod, in_num_prod}
  `define BS_GATE_OUTPUTS {out_valid, out_accept, out_meta, out_x, out_y, out_sigma}

  function automatic string field_name(input int field);
    case (field)
      0: return "out_valid";
      1: return "out_accept";
      2: return "out_meta";
      3: return "out_x";
      4: return "out_y";
      default: return "out_sigma";
    endcase
  endfunction

  function automatic int field_width(input int field);
    case (field)
      0, 1: return 1;
      2: return META_W;
      3, 4: return COORD_W;
      default: return SIGMA_W;
    endcase
  endfunction
`else
  logic                       ent_valid;
  logic [ ENT_W-1:0]          ent;
  logic                       out_valid;
  logic [META_W-1:0]          out_meta;
  logic [ POS_W-1:0]          out_x;
  logic [ POS_W-1:0]          out_y;
  logic [       2:0][P_W-1:0] out_det_prod;
  logic [  2:0][2:0][P_W-1:0] out_num_prod;

  bs_nms_solve_cof dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .ent      (ent),
      .ent_valid(ent_valid),
      .out_valid(out_valid),
      .out_meta (out_meta),
      .out_x    (out_x),
      .out_y    (out_y),
      .out_det_prod(out_det_prod),
      .out_num_prod(out_num_prod)
  );

  `define BS_GATE_BENCH "tb_nms_solve_gate"
  `define BS_GATE_INPUTS {rst_n, ent_valid, ent}
  `define BS_GATE_OUTPUTS {out_valid, out_meta, out_x, out_y, out_det_prod, out_num_prod}

  function automatic string field_name(input int field);
    case (field)
      0: return "out_valid";
      1: return "out_meta";
      2: return "out_x";
      3: return "out_y";
      4: return "out_det_prod";
      default: return "out_num_prod";
    endcase
  endfunction

  function automatic int field_width(input int field);
    case (field)
      0: return 1;
      1: return META_W;
      2, 3: return POS_W;
      4: return 3 * P_W;
      default: return 9 * P_W;
    endcase
  endfunction
`endif

  `include "bs_gate_vec.svh"

`ifdef BS_GATE_RTL
  import bs_nms_pkg::*;

  initial begin
    int entry_width;
    int meta_width;
    entry_width = $bits(bs_nms_ent_t);
    meta_width  = $bits(bs_nms_meta_t);
    if (ENT_W != entry_width || META_W != meta_width || POS_W != bs_pkg::POS_W
        || COORD_W != bs_pkg::COORD_W || SIGMA_W != bs_pkg::SIGMA_W) begin
      $fatal(1, "widths differ from bs_pkg and bs_nms_pkg");
    end
  end

  localparam real TOP = 2147483647.0;
  localparam real BOTTOM = -2147483648.0;

  function automatic real fraction();
    return real'(random64() % 64'd1000000) / 1000000.0;
  endfunction

  function automatic logic [31:0] clamp(input real value);
    if (value > TOP) return 32'h7FFF_FFFF;
    if (value < BOTTOM) return 32'h8000_0000;
    return 32'(longint'(value));
  endfunction

  // Responses around a quadratic with its top at offset (x, y, s) from the centre. The
  // curvature along each axis is given per axis, and a negative one makes a saddle.
  function automatic bs_nms_cube_t quadratic(input real top, input real curve[3],
                                             input real coupling[3], input real offset[3]);
    bs_nms_cube_t cube;
    for (int s = 0; s < 3; s++) begin
      for (int r = 0; r < 3; r++) begin
        for (int c = 0; c < 3; c++) begin
          real dx;
          real dy;
          real ds;
          dx = real'(c - 1) - offset[0];
          dy = real'(r - 1) - offset[1];
          ds = real'(s - 1) - offset[2];
          cube[s][r][c] = clamp(top - 0.5 * (curve[0] * dx * dx + curve[1] * dy * dy
              + curve[2] * ds * ds) - coupling[0] * dx * dy - coupling[1] * dx * ds
              - coupling[2] * dy * ds);
        end
      end
    end
    return cube;
  endfunction

  typedef enum int {
    WELL,
    FAR,
    SADDLE,
    FLAT,
    RANDOM,
    SMALL,
    EXTREME,
    RAW
  } kind_t;

  function automatic kind_t pick_kind();
    int roll;
    roll = int'(random64() % 100);
    if (roll < 35) return WELL;
    if (roll < 45) return FAR;
    if (roll < 55) return SADDLE;
    if (roll < 65) return FLAT;
    if (roll < 75) return RANDOM;
    if (roll < 85) return SMALL;
    if (roll < 90) return EXTREME;
    return RAW;
  endfunction

  // Derivative terms of one neighbourhood of the given kind
  function automatic bs_nms_ent_t terms(input kind_t kind);
    bs_nms_cube_t cube;
    bs_nms_ent_t  entry;
    real          scale;
    real          curve   [3];
    real          coupling[3];
    real          offset  [3];
    scale = 2.0 ** real'(random64() % 64'd27);
    for (int i = 0; i < 3; i++) begin
      curve[i] = scale * (1.0 + fraction());
      coupling[i] = scale * 0.6 * (fraction() - 0.5);
      offset[i] = 0.9 * (fraction() - 0.5);
    end
    case (kind)
      FAR: offset[int'(random64()%3)] = (chance(50) ? 1.0 : -1.0) * (0.5 + fraction());
      SADDLE: curve[int'(random64()%3)] = -curve[0];
      FLAT: begin
        curve[int'(random64()%3)] = 0.0;
        for (int i = 0; i < 3; i++) coupling[i] = 0.0;
        if (chance(50)) curve = '{0.0, 0.0, 0.0};
      end
      default: ;
    endcase
    cube = quadratic(real'(random64() % 64'h8000_0000), curve, coupling, offset);
    for (int s = 0; s < 3; s++) begin
      for (int r = 0; r < 3; r++) begin
        for (int c = 0; c < 3; c++) begin
          case (kind)
            RANDOM:  cube[s][r][c] = 32'(random64());
            SMALL:   cube[s][r][c] = 32'(signed'(4'(random64())));
            EXTREME: cube[s][r][c] = chance(50) ? 32'h7FFF_FFFF : 32'h8000_0000;
            default: ;
          endcase
        end
      end
    end
    entry = derive(cube);
    if (kind == RAW) begin
      entry = ENT_W'({random_wide()});
    end
    return entry;
  endfunction

  function automatic logic [POS_W-1:0] pick_position();
    case (int'(random64() % 8))
      0: return '0;
      1: return '1;
      2: return POS_W'(random64() % 4);
      default: return POS_W'(random64());
    endcase
  endfunction

  // Entry with the fields carried through, one in twelve a frame token
  function automatic bs_nms_ent_t pick_entry();
    bs_nms_ent_t entry;
    bs_nms_ent_t other;
    entry = terms(pick_kind());
    other = ENT_W'({random_wide()});
    entry.valid = 1'b1;
    entry.is_tok = chance(8);
    entry.stream = other.stream;
    entry.scale = other.scale;
    entry.x = pick_position();
    entry.y = pick_position();
    entry.c = other.c;
    entry.lap = other.lap;
    entry.tok = other.tok;
    return entry;
  endfunction

  // Pacing: back to back, or one cycle in 1.4, 3 or 20, changed every 200 cycles
  int rate = 100;

  task automatic pace(input int cycle);
    if (cycle % 200 == 0) begin
      case (int'(random64() % 4))
        0: rate = 100;
        1: rate = 70;
        2: rate = 30;
        default: rate = 5;
      endcase
    end
  endtask

`ifdef BS_GATE_QUOT
  // Stimulus of the second half is made by the RTL of the first half from the same kind
  // of entries, and one entry in seven gets the products of random 16-bit terms in place
  // of its own, so that the quotient also sees values the first half never forms.
  bs_nms_ent_t                       front_ent;
  logic                              front_ent_valid;
  logic                              front_valid;
  bs_nms_meta_t                      front_meta;
  logic         [POS_W-1:0]          front_x;
  logic         [POS_W-1:0]          front_y;
  logic         [      2:0][P_W-1:0] front_det_prod;
  logic         [ 2:0][2:0][P_W-1:0] front_num_prod;

  bs_nms_solve_cof u_front (
      .clk      (clk),
      .rst_n    (rst_n),
      .ent      (front_ent),
      .ent_valid(front_ent_valid),
      .out_valid(front_valid),
      .out_meta (front_meta),
      .out_x    (front_x),
      .out_y    (front_y),
      .out_det_prod(front_det_prod),
      .out_num_prod(front_num_prod)
  );

  task automatic drive(input int cycle);
    rst_n = !(cycle < 10 || (cycle >= RESET_AGAIN && cycle < RESET_AGAIN + 3));
    pace(cycle);
    front_ent_valid = rst_n && chance(rate);
    front_ent = front_ent_valid ? pick_entry() : ENT_W'({random_wide()});
    in_valid = front_valid;
    in_meta = front_meta;
    in_x = front_x;
    in_y = front_y;
    in_det_prod = front_det_prod;
    in_num_prod = front_num_prod;
    if (chance(14)) begin
      int bits;
      logic signed [V_W-1:0] mat[6], cof[6], rhs[3], c[3][3];
      bits = chance(30) ? 4 : 16;
      for (int i = 0; i < 6; i++) begin
        mat[i] = V_W'(signed'(V_W'(random64()) >>> (V_W - bits)));
        cof[i] = V_W'(signed'(V_W'(random64()) >>> (V_W - bits)));
      end
      for (int i = 0; i < 3; i++) begin
        rhs[i] = V_W'(signed'(V_W'(random64()) >>> (V_W - bits)));
      end

      // Products of random 16-bit terms, in the symmetric cofactor order of stage 9
      c = '{'{cof[0], cof[3], cof[4]}, '{cof[3], cof[1], cof[5]}, '{cof[4], cof[5], cof[2]}};
      in_det_prod[0] = mat[0] * c[0][0];
      in_det_prod[1] = mat[3] * c[0][1];
      in_det_prod[2] = mat[4] * c[0][2];
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 3; j++) begin
          in_num_prod[i][j] = c[i][j] * rhs[j];
        end
      end
    end
  endtask
`else
  task automatic drive(input int cycle);
    rst_n = !(cycle < 10 || (cycle >= RESET_AGAIN && cycle < RESET_AGAIN + 3));
    pace(cycle);
    ent_valid = rst_n && chance(rate);
    ent = ent_valid ? pick_entry() : ENT_W'({random_wide()});
  endtask
`endif

  int results = 0;
  int accepted = 0;

  always @(negedge clk) begin
    if (rst_n && out_valid) results++;
`ifdef BS_GATE_QUOT
    if (rst_n && out_valid && out_accept) accepted++;
`endif
  end

`ifdef BS_GATE_QUOT
  final $display("%0d results, %0d accepted", results, accepted);
`else
  final $display("%0d results", results);
`endif

  function automatic logic [RESULT_W-1:0] care();
    return vec_cycle >= FILLED ? '1 : CONTROL;
  endfunction
`endif

endmodule
