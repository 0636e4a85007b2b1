// Reference model and stimulus of the descriptor, normalization and engine tests, written
// from the descriptor and normalization specification.
package desc_tb_pkg;
  import bs_pkg::*;

  localparam int GRID = 24;
  localparam int READS = GRID * GRID;

  // Fraction bits of the Haar lane, and the lane value of 1.0
  localparam int LANE_FRAC_W = HAARI_W - HAAR_W;
  localparam int LANE_ONE = 1 << LANE_FRAC_W;
  localparam longint LANE_MAX = (longint'(1) <<< (HAARI_W - 1)) - LANE_ONE;
  localparam longint LANE_MIN = -(longint'(1) <<< (HAARI_W - 1));

  // Haar fields the store model answers with
  typedef enum int {
    FIELD_RANDOM,
    FIELD_SMOOTH,
    FIELD_EXTREME,
    FIELD_ZERO,
    FIELD_TINY,
    FIELD_LOW,
    FIELD_GRID,
    FIELD_GRID_LOW
  } field_e;

  // One point offered to the descriptor unit
  class desc_point;
    bs_point_t                 point;
    logic        [ SLOT_W-1:0] slot;
    logic                      upright;
    logic                      lost;
    logic        [ANGLE_W-1:0] angle;
    logic signed [       15:0] cos_a;
    logic signed [       15:0] sin_a;
    int                        fail_read;
    field_e                    field;
    int                        field_seed;
    int                        id;

    function new();
      point = '0;
      fail_read = -1;
    endfunction
  endclass

  // Expected results of one point
  class desc_expect;
    logic signed [SMP_COORD_W-1:0] req_u [    READS];
    logic signed [SMP_COORD_W-1:0] req_v [    READS];
    longint                        sums  [       64];
    logic        [ AXI_DATA_W-1:0] beats [REC_BEATS];
    bit                            emits;
  endclass

  function automatic int unsigned mix(int unsigned value);
    value = value ^ (value >> 16);
    value = value * 32'h7feb352d;
    value = value ^ (value >> 15);
    value = value * 32'h846ca68b;
    value = value ^ (value >> 16);
    return value;
  endfunction

  // Integer Haar pair of a store grid point, for the fields that go through the lane
  // interpolation
  function automatic void grid_haar(field_e field, int seed, int col, int row, output longint hx,
                                    output longint hy);
    int unsigned h;
    h = mix(32'(col) * 32'h9e3779b1 ^ mix(32'(row) * 32'h85ebca6b + 32'(seed)));
    if (field == FIELD_GRID_LOW) begin
      hx = longint'(h % 25) - 12;
      hy = longint'((h >> 12) % 25) - 12;
    end else begin
      hx = longint'(h % 4001) - 2000;
      hy = longint'((h >> 12) % 4001) - 2000;
    end
  endfunction

  // Lane interpolation of a grid field as bs_sri does it, and the exact value
  function automatic void grid_interp(field_e field, int seed, logic signed [SMP_COORD_W-1:0] u,
                                      logic signed [SMP_COORD_W-1:0] v, output longint lane[2],
                                      output real exact[2]);
    int col;
    int row;
    longint fu;
    longint fv;
    longint w[2][2];
    longint acc[2];
    col = int'(u) >>> 12;
    row = int'(v) >>> 12;
    fu = longint'(int'(u) & 4095);
    fv = longint'(int'(v) & 4095);
    w[0][0] = (4096 - fu) * (4096 - fv);
    w[0][1] = fu * (4096 - fv);
    w[1][0] = (4096 - fu) * fv;
    w[1][1] = fu * fv;
    acc[0] = 0;
    acc[1] = 0;
    for (int r = 0; r < 2; r++) begin
      for (int k = 0; k < 2; k++) begin
        longint hx;
        longint hy;
        grid_haar(field, seed, col + k, row + r, hx, hy);
        acc[0] += w[r][k] * hx;
        acc[1] += w[r][k] * hy;
      end
    end
    for (int c = 0; c < 2; c++) begin
      lane[c]  = (acc[c] + (longint'(1) <<< (23 - LANE_FRAC_W))) >>> (24 - LANE_FRAC_W);
      exact[c] = real'(acc[c]) / 16777216.0;
    end
  endfunction

  // Lane answer at a read position: HaarX in the low HAARI_W bits, HaarY above, both with
  // LANE_FRAC_W fraction bits
  function automatic logic [2*HAARI_W-1:0] haar_value(
      field_e field, int seed, logic signed [SMP_COORD_W-1:0] u, logic signed [SMP_COORD_W-1:0] v);
    int unsigned h;
    longint hx;
    longint hy;
    h = mix(32'(u) * 32'h9e3779b1 ^ mix(32'(v) + 32'(seed)));
    case (field)
      FIELD_RANDOM: begin
        hx = longint'(h % (4000 * LANE_ONE + 1)) - 2000 * LANE_ONE;
        hy = longint'((h >> 12) % (4000 * LANE_ONE + 1)) - 2000 * LANE_ONE;
      end
      FIELD_SMOOTH: begin
        hx = ((longint'(u) * 3 + longint'(v) * 5) * LANE_ONE >>> 4) % (3000 * LANE_ONE);
        hy = ((longint'(v) * 7 - longint'(u) * 2) * LANE_ONE >>> 4) % (3000 * LANE_ONE);
      end
      FIELD_EXTREME: begin
        case (h % 4)
          0: hx = LANE_MAX;
          1: hx = LANE_MIN;
          2: hx = 0;
          default: hx = longint'((h >> 4) % (LANE_MAX - LANE_MIN + 1)) + LANE_MIN;
        endcase
        case ((h >> 2) % 4)
          0: hy = LANE_MIN;
          1: hy = LANE_MAX;
          2: hy = longint'((h >> 8) % (LANE_MAX - LANE_MIN + 1)) + LANE_MIN;
          default: hy = 0;
        endcase
      end
      FIELD_ZERO: begin
        hx = 0;
        hy = 0;
      end
      FIELD_LOW: begin
        hx = longint'(h % (60 * LANE_ONE + 1)) - 30 * LANE_ONE;
        hy = longint'((h >> 12) % (60 * LANE_ONE + 1)) - 30 * LANE_ONE;
      end
      FIELD_GRID, FIELD_GRID_LOW: begin
        longint lane[2];
        real exact[2];
        grid_interp(field, seed, u, v, lane, exact);
        hx = lane[0];
        hy = lane[1];
      end
      default: begin
        hx = longint'(h % 3) - 1;
        hy = longint'((h >> 8) % 3) - 1;
      end
    endcase
    return {HAARI_W'(hy), HAARI_W'(hx)};
  endfunction

  // Haar pair the floating-point model sees: the exact interpolation for grid fields,
  // otherwise the lane value itself
  function automatic void haar_real(field_e field, int seed, logic signed [SMP_COORD_W-1:0] u,
                                    logic signed [SMP_COORD_W-1:0] v, output real hx,
                                    output real hy);
    if (field == FIELD_GRID || field == FIELD_GRID_LOW) begin
      longint lane[2];
      real exact[2];
      grid_interp(field, seed, u, v, lane, exact);
      hx = exact[0];
      hy = exact[1];
    end else begin
      logic [2*HAARI_W-1:0] data;
      data = haar_value(field, seed, u, v);
      hx   = real'($signed(data[HAARI_W-1:0])) / real'(LANE_ONE);
      hy   = real'($signed(data[2*HAARI_W-1:HAARI_W])) / real'(LANE_ONE);
    end
  endfunction

  // Sample position in 1/4096 cell: floor(256 (c + 8) / s0) - 4096
  function automatic longint grid_position(int coord, int scale);
    return longint'((256 * (coord + 8)) / (scale + 2) - 4096);
  endfunction

  function automatic longint sat(longint value, int bits);
    longint top;
    top = (longint'(1) <<< (bits - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  function automatic longint axis_weight(int region, int offset);
    real value;
    value = 4096.0 * $exp(-(offset * offset) / 12.5) * $exp(-((region - 1.5) ** 2) / 4.5);
    return longint'($floor(value + 0.5));
  endfunction

  function automatic longint rsqrt_seed(int index);
    return longint'($floor(65536.0 / $sqrt((index + 0.5) / 128.0) + 0.5));
  endfunction

  function automatic int msb(longint value);
    int index;
    index = 0;
    for (int i = 0; i < 63; i++) if (value[i]) index = i;
    return index;
  endfunction

  // Normalization of 64 sums to int16
  function automatic void normalize(input longint sums[64], output longint out[64]);
    longint m;
    longint a[64];
    longint b;
    longint q;
    longint n;
    longint y0;
    longint p2;
    longint e_big;
    longint c;
    longint y;
    longint g;
    int e;
    int s;
    int k;
    m = 0;
    foreach (sums[i]) m = m | (sums[i] < 0 ? (~sums[i] & 64'hffff_ffff) : sums[i]);
    e = (m == 0) ? 0 : msb(m);
    s = e - 16;
    foreach (sums[i]) a[i] = (s >= 0) ? (sums[i] >>> s) : (sums[i] * (longint'(1) <<< (-s)));
    q = 0;
    foreach (a[i]) begin
      b = (a[i] + 2) >>> 2;
      if (b > 32767) b = 32767;
      q += b * b;
    end
    if (q == 0) begin
      foreach (out[i]) out[i] = 0;
      return;
    end
    k = msb(q) / 2;
    n = (2 * k <= 30) ? (q <<< (30 - 2 * k)) : (q >>> (2 * k - 30));
    y0 = rsqrt_seed(int'(n >>> 23));
    p2 = y0 * y0;
    e_big = (longint'(1) <<< 42) - (n >>> 10) * (p2 >>> 10);
    c = e_big >>> 21;
    y = 256 * y0 + ((y0 * c) >>> 14);
    g = ((y <<< 15) - y) >>> 20;
    foreach (a[i]) begin
      longint d;
      d = (a[i] * g + (longint'(1) <<< (5 + k))) >>> (6 + k);
      if (d > 32767) d = 32767;
      if (d < -32767) d = -32767;
      out[i] = d;
    end
  endfunction

  // Record of a point from its normalized descriptor
  function automatic void pack_record(desc_point p, longint out[64],
                                      output logic [AXI_DATA_W-1:0] beats[REC_BEATS]);
    bs_rec_hdr_t header;
    header = '0;
    header.x = p.point.x;
    header.y = p.point.y;
    header.scale_code = 8'(p.point.scale);
    header.flags[FLAG_LAP] = p.point.lap_sign;
    header.flags[FLAG_UPRIGHT] = p.upright;
    header.angle = p.upright ? '0 : p.angle;
    header.response = p.point.response;
    header.frame_num = p.point.frame_num;
    header.sigma = p.point.sigma;
    beats[0] = header;
    for (int q = 0; q < 8; q++) begin
      beats[1+q] = '0;
      for (int i = 0; i < 8; i++) beats[1+q][16*i+:16] = 16'(out[8*q+i]);
    end
  endfunction

  // Reads, sums and record of a point
  function automatic desc_expect model(desc_point p);
    desc_expect x;
    longint c;
    longint s;
    longint u0;
    longint v0;
    longint out[64];
    x  = new();
    c  = p.upright ? 16384 : longint'(p.cos_a);
    s  = p.upright ? 0 : longint'(p.sin_a);
    u0 = grid_position(int'(p.point.x), int'(p.point.scale));
    v0 = grid_position(int'(p.point.y), int'(p.point.scale));
    foreach (x.sums[i]) x.sums[i] = 0;
    for (int r = 0; r < GRID; r++) begin
      for (int col = 0; col < GRID; col++) begin
        longint au;
        longint av;
        logic [2*HAARI_W-1:0] data;
        longint hx;
        longint hy;
        longint rx;
        longint ry;
        int idx;
        idx = GRID * r + col;
        au = 8 * u0 + 4 + (2 * col - 23) * c - (2 * r - 23) * s;
        av = 8 * v0 + 4 + (2 * col - 23) * s + (2 * r - 23) * c;
        x.req_u[idx] = SMP_COORD_W'(au >>> 3);
        x.req_v[idx] = SMP_COORD_W'(av >>> 3);
        data = haar_value(p.field, p.field_seed, x.req_u[idx], x.req_v[idx]);
        hx = longint'($signed(data[HAARI_W-1:0]));
        hy = longint'($signed(data[2*HAARI_W-1:HAARI_W]));
        rx = sat((((hx * c) >>> 8) + ((hy * s) >>> 8) + 32) >>> 6, 25);
        ry = sat((((hy * c) >>> 8) - ((hx * s) >>> 8) + 32) >>> 6, 25);
        for (int i = 0; i < 4; i++) begin
          for (int j = 0; j < 4; j++) begin
            if (r >= 5 * i && r <= 5 * i + 8 && col >= 5 * j && col <= 5 * j + 8) begin
              longint w;
              longint cx;
              longint cy;
              w  = (axis_weight(i, r - 5 * i - 4) * axis_weight(j, col - 5 * j - 4) + 128) >>> 8;
              cx = (w * rx + (longint'(1) <<< 14)) >>> 15;
              cy = (w * ry + (longint'(1) <<< 14)) >>> 15;
              x.sums[16*i+4*j+0] += cx;
              x.sums[16*i+4*j+1] += cy;
              x.sums[16*i+4*j+2] += (cx < 0) ? -cx : cx;
              x.sums[16*i+4*j+3] += (cy < 0) ? -cy : cy;
            end
          end
        end
      end
    end
    normalize(x.sums, out);
    pack_record(p, out, x.beats);
    x.emits = !p.lost && (p.fail_read < 0);
    return x;
  endfunction

  // Floating-point descriptor at the same sample positions, with the exact Haar values, angle,
  // Gaussians and length, for the accuracy figure
  function automatic void float_descriptor(desc_point p, desc_expect x, output real out[64]);
    real theta;
    real c;
    real s;
    real sums  [64];
    real len;
    theta = p.upright ? 0.0 : 2.0 * 3.14159265358979323846 * real'(p.angle) / 65536.0;
    c = $cos(theta);
    s = $sin(theta);
    foreach (sums[i]) sums[i] = 0.0;
    for (int r = 0; r < GRID; r++) begin
      for (int col = 0; col < GRID; col++) begin
        real hx;
        real hy;
        real rx;
        real ry;
        haar_real(p.field, p.field_seed, x.req_u[GRID*r+col], x.req_v[GRID*r+col], hx, hy);
        rx = hx * c + hy * s;
        ry = hy * c - hx * s;
        for (int i = 0; i < 4; i++) begin
          for (int j = 0; j < 4; j++) begin
            if (r >= 5 * i && r <= 5 * i + 8 && col >= 5 * j && col <= 5 * j + 8) begin
              real w;
              w = $exp(-((r - 5 * i - 4) ** 2) / 12.5 - ((col - 5 * j - 4) ** 2) / 12.5 -
                       ((i - 1.5) ** 2) / 4.5 - ((j - 1.5) ** 2) / 4.5);
              sums[16*i+4*j+0] += w * rx;
              sums[16*i+4*j+1] += w * ry;
              sums[16*i+4*j+2] += w * ((rx < 0.0) ? -rx : rx);
              sums[16*i+4*j+3] += w * ((ry < 0.0) ? -ry : ry);
            end
          end
        end
      end
    end
    len = 0.0;
    foreach (sums[i]) len += sums[i] * sums[i];
    len = $sqrt(len);
    foreach (out[i]) out[i] = (len > 0.0) ? 32767.0 * sums[i] / len : 0.0;
  endfunction

  // Q1.14 cosine and sine of an angle in units of 2 pi / 65536
  function automatic void trig(input logic [ANGLE_W-1:0] angle, output logic signed [15:0] cos_a,
                               output logic signed [15:0] sin_a);
    real theta;
    theta = 2.0 * 3.14159265358979323846 * real'(angle) / 65536.0;
    cos_a = 16'(longint'($floor(16384.0 * $cos(theta) + 0.5)));
    sin_a = 16'(longint'($floor(16384.0 * $sin(theta) + 0.5)));
  endfunction
endpackage
