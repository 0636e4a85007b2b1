// Bit-exact transaction-level model of one stream: detection, admission caps, threshold
// loop, orientation, descriptor, normalization and record.
package bs_tlm_pkg;

  // Configuration as armed by software
  class bs_tlm_cfg;
    int width;
    int height;
    int upright;
    int min_pts;
    int max_pts;
    int grid_x;
    int grid_y;
    int th_gain;
    longint th_init;
    longint th_min;
    longint th_max;

    function new();
      grid_x = 1;
      grid_y = 1;
    endfunction

    function bs_tlm_cfg copy();
      bs_tlm_cfg c = new();
      c.width   = width;
      c.height  = height;
      c.upright = upright;
      c.min_pts = min_pts;
      c.max_pts = max_pts;
      c.grid_x  = grid_x;
      c.grid_y  = grid_y;
      c.th_gain = th_gain;
      c.th_init = th_init;
      c.th_min  = th_min;
      c.th_max  = th_max;
      return c;
    endfunction
  endclass

  // One candidate with its admission decision and expected record
  class bs_tlm_point;
    int stream;
    int frame_num;
    int scale;
    int x;
    int y;
    int sigma;
    int lap;
    int angle;
    longint response;
    shortint desc[64];
    byte unsigned rec[144];
    bit capped;
    // Extra detail; cap_reason is 1 for the cell cap and 2 for the frame cap
    int grid_cell;
    int cap_reason;
    int upright;
    int cos_a;
    int sin_a;
    longint sums[64];
    // Highest grid row of its scale that a read needs, -2 when none. The orientation lane
    // reads the SII ring, the descriptor lane the Haar ring.
    int sii_row_max = -2;
    int haar_row_max = -2;

    function string key();
      return $sformatf("s%0d f%0d sc%0d x%0d y%0d", stream, frame_num, scale, x, y);
    endfunction
  endclass

  // Integer helpers
  function automatic int bitlen(longint v);
    int n = 0;
    while (v > 0) begin
      v = v >> 1;
      n++;
    end
    return n;
  endfunction

  function automatic longint wrap(longint v, int bits);
    longint m = longint'(1) << bits;
    longint r = v & (m - 1);
    if (r >= (m >> 1)) r -= m;
    return r;
  endfunction

  function automatic longint sat(longint v, int bits);
    longint hi = (longint'(1) << (bits - 1)) - 1;
    if (v > hi) return hi;
    if (v < -hi - 1) return -hi - 1;
    return v;
  endfunction

  function automatic longint labs(longint v);
    return v < 0 ? -v : v;
  endfunction

  // Floor of a / b for b > 0
  function automatic longint fdiv(longint a, longint b);
    longint q = a / b;
    if ((a % b != 0) && (a < 0)) q--;
    return q;
  endfunction

  // Detector constants by map: filter size, normalization multiplier and shift
  localparam int NUM_MAPS = 6;
  localparam int MAP_L[NUM_MAPS] = '{9, 15, 21, 27, 39, 51};
  localparam int MAP_M[NUM_MAPS] = '{25891, 18641, 19022, 23014, 22061, 25801};
  localparam int MAP_S[NUM_MAPS] = '{13, 14, 15, 16, 17, 18};

  // Scale index: centre map, octave step, sigma centre and step (8.8)
  localparam int SCALE_MAP[4] = '{1, 2, 3, 4};
  localparam int SCALE_LO[4] = '{0, 1, 1, 3};
  localparam int SCALE_HI[4] = '{2, 3, 4, 5};
  localparam int SCALE_STEP[4] = '{1, 1, 2, 2};
  localparam int SIGMA_C[4] = '{512, 717, 922, 1331};
  localparam int SIGMA_D[4] = '{205, 205, 410, 410};

  // Orientation Gaussian weights by r2
  function automatic longint ori_gauss(int r2);
    case (r2)
      0: return 32768;
      1: return 30249;
      2: return 27923;
      4: return 23794;
      5: return 21965;
      8: return 17278;
      9: return 15950;
      10: return 14724;
      13: return 11582;
      16: return 9111;
      17: return 8410;
      18: return 7764;
      20: return 6616;
      25: return 4435;
      26: return 4094;
      29: return 3220;
      32: return 2533;
      34: return 2159;
      default: return 0;
    endcase
  endfunction

  localparam int CORDIC_STEPS = 16;
  localparam longint CORDIC_A[CORDIC_STEPS] = '{
      131072,
      77376,
      40884,
      20753,
      10417,
      5213,
      2607,
      1304,
      652,
      326,
      163,
      81,
      41,
      20,
      10,
      5
  };
  localparam longint CORDIC_C0 = 159188;

  // Descriptor subregion weights W[k][t + 4]
  localparam int DESC_W[4][9] = '{
      '{691, 1209, 1804, 2293, 2484, 2293, 1804, 1209, 691},
      '{1077, 1886, 2814, 3577, 3875, 3577, 2814, 1886, 1077},
      '{1077, 1886, 2814, 3577, 3875, 3577, 2814, 1886, 1077},
      '{691, 1209, 1804, 2293, 2484, 2293, 1804, 1209, 691}
  };

  // Vectoring CORDIC on (x, y); returns the angle in 2**-20 turn and, when asked, the
  // unit vector that follows the same rotations (scaled by 2**18)
  function automatic longint cordic(longint x_in, longint y_in, output longint cx,
                                    output longint cy);
    longint x = x_in;
    longint y = y_in;
    longint z = 0;
    cx = CORDIC_C0;
    cy = 0;
    if (x < 0) begin
      x  = -x;
      y  = -y;
      z  = longint'(1) << 19;
      cx = -CORDIC_C0;
    end
    for (int i = 0; i < CORDIC_STEPS; i++) begin
      longint nx, ny, ncx, ncy;
      if (y >= 0) begin
        nx  = x + (y >>> i);
        ny  = y - (x >>> i);
        z   = z + CORDIC_A[i];
        ncx = cx - (cy >>> i);
        ncy = cy + (cx >>> i);
      end else begin
        nx  = x - (y >>> i);
        ny  = y + (x >>> i);
        z   = z - CORDIC_A[i];
        ncx = cx + (cy >>> i);
        ncy = cy - (cx >>> i);
      end
      x  = nx;
      y  = ny;
      cx = ncx;
      cy = ncy;
    end
    return z & ((longint'(1) << 20) - 1);
  endfunction

  // Lane positions in 1/4096 cell; the Haar lane keeps HAARI_FRAC_W fraction bits
  localparam int SMP_FRAC_W = 12;
  localparam int SMP_COORD_W = SMP_FRAC_W + 12;
  localparam longint SMP_ONE = longint'(1) << SMP_FRAC_W;
  localparam int SII_IW = 2 * SMP_FRAC_W + 20;
  localparam int ORI_L_W = 2 * SMP_FRAC_W + 17;
  // Fraction bits of the descriptor sample offsets
  localparam int DESC_POS_W = 15;
  localparam int HAARI_FRAC_W = 8;
  localparam int DESC_RADIUS_Q = 4164;

  // Bilinear Haar interpolation of the descriptor lane, rounded half up
  function automatic longint interp_haar(longint h00, longint h01, longint h10, longint h11,
                                         longint fu, longint fv);
    int drop = 2 * SMP_FRAC_W - HAARI_FRAC_W;
    longint t0 = (SMP_ONE - fu) * h00 + fu * h01;
    longint t1 = (SMP_ONE - fu) * h10 + fu * h11;
    return ((SMP_ONE - fv) * t0 + fv * t1 + (longint'(1) << (drop - 1))) >>> drop;
  endfunction

  // Haar pair in 1/256 turned into the point's frame, eight fraction bits. Each product
  // is floored on its own before the rounded sum.
  function automatic void rotate_haar(longint hx, longint hy, longint cc, longint ss,
                                      output longint rx, output longint ry);
    rx = sat((((hx * cc) >>> 8) + ((hy * ss) >>> 8) + 32) >>> 6, 25);
    ry = sat((((hy * cc) >>> 8) - ((hx * ss) >>> 8) + 32) >>> 6, 25);
  endfunction

  class bs_tlm;
    int stream;
    // Build options the model cannot see from the configuration
    int det_lanes = 2;
    bit orient_en = 1'b1;
    bit octave2_en = 1'b1;

    bs_tlm_cfg active;
    bs_tlm_cfg armed;
    bit arm_pending;
    longint th;
    int frame_count;
    // Threshold each frame was detected with, by frame number
    longint frame_th[int];

    // Frame state
    protected int fw;
    protected int fh;
    protected longint integ[];
    protected int resp[NUM_MAPS][];
    protected bit ok[NUM_MAPS][];
    protected bit lapm[NUM_MAPS][];
    protected bs_tlm_point found[longint];
    // Descriptor reads whose block leaves the rows admission works out for the point
    int window_misses;
    // Candidates of the last frame run
    bs_tlm_point last_points[$];

    function new(int stream);
      this.stream = stream;
      active = new();
      armed = null;
      arm_pending = 1'b0;
      th = 0;
      frame_count = 0;
    endfunction

    function void set_cfg(bs_tlm_cfg cfg);
      armed = cfg.copy();
      arm_pending = 1'b1;
    endfunction

    function longint threshold();
      return th;
    endfunction

    // Integral image with the border rule: zero left and above, clamped right and below
    function longint ii(int x, int y);
      if (x < 0 || y < 0) return 0;
      if (x >= fw) x = fw - 1;
      if (y >= fh) y = fh - 1;
      return integ[y*fw+x];
    endfunction

    function longint box(int x0, int x1, int y0, int y1);
      return ii(x1, y1) - ii(x0 - 1, y1) - ii(x1, y0 - 1) + ii(x0 - 1, y0 - 1);
    endfunction

    function void build_integral(byte unsigned pix[]);
      longint col[];
      col   = new[fw];
      integ = new[fw * fh];
      foreach (col[i]) col[i] = 0;
      for (int y = 0; y < fh; y++) begin
        longint run = 0;
        for (int x = 0; x < fw; x++) begin
          col[x] += pix[y*fw+x];
          run += col[x];
          integ[y*fw+x] = run;
        end
      end
    endfunction

    function void build_maps();
      for (int m = 0; m < NUM_MAPS; m++) begin
        int l = MAP_L[m] / 3;
        int r = (MAP_L[m] - 1) / 2;
        int h = (l - 1) / 2;
        resp[m] = new[fw * fh];
        ok[m]   = new[fw * fh];
        lapm[m] = new[fw * fh];
        for (int y = 0; y < fh; y++) begin
          for (int x = 0; x < fw; x++) begin
            longint dxx, dyy, dxy, nxx, nyy, nxy, w;
            int i = y * fw + x;
            ok[m][i] = (x >= r) && (x <= fw - 1 - r) && (y >= r) && (y <= fh - 1 - r);
            if (m >= 4 && ((x % 2) != 0 || (y % 2) != 0)) ok[m][i] = 1'b0;
            resp[m][i] = 0;
            lapm[m][i] = 1'b0;
            if (!ok[m][i]) continue;
            dyy = box(x - l + 1, x + l - 1, y - r, y + r) -
                3 * box(x - l + 1, x + l - 1, y - h, y + h);
            dxx = box(x - r, x + r, y - l + 1, y + l - 1) -
                3 * box(x - h, x + h, y - l + 1, y + l - 1);
            dxy = box(x - l, x - 1, y - l, y - 1) + box(x + 1, x + l, y + 1, y + l) -
                box(x + 1, x + l, y - l, y - 1) - box(x - l, x - 1, y + 1, y + l);
            nxx = (dxx * MAP_M[m] + (longint'(1) << (MAP_S[m] - 1))) >>> MAP_S[m];
            nyy = (dyy * MAP_M[m] + (longint'(1) << (MAP_S[m] - 1))) >>> MAP_S[m];
            nxy = (dxy * MAP_M[m] + (longint'(1) << (MAP_S[m] - 1))) >>> MAP_S[m];
            w = (nxy * 934 + 512) >>> 10;
            resp[m][i] = int'(wrap(nxx * nyy - w * w, 32));
            lapm[m][i] = (nxx + nyy) < 0;
          end
        end
      end
    endfunction

    function bit valid_at(int m, int x, int y);
      if (x < 0 || y < 0 || x >= fw || y >= fh) return 1'b0;
      return ok[m][y*fw+x];
    endfunction

    function longint v_at(int m, int x, int y);
      return longint'(resp[m][y*fw+x]);
    endfunction

    // Map of scale sc at offset ds (-1, 0, 1)
    function int map_of(int sc, int ds);
      if (ds < 0) return SCALE_LO[sc];
      if (ds > 0) return SCALE_HI[sc];
      return SCALE_MAP[sc];
    endfunction

    // 3x3x3 maximum test; c must be positive and above all 26 neighbours
    function bit is_max(int sc, int x, int y);
      int st = SCALE_STEP[sc];
      longint c;
      if (!valid_at(map_of(sc, 0), x, y)) return 1'b0;
      c = v_at(map_of(sc, 0), x, y);
      if (c <= 0) return 1'b0;
      for (int ds = -1; ds <= 1; ds++) begin
        for (int dy = -1; dy <= 1; dy++) begin
          for (int dx = -1; dx <= 1; dx++) begin
            int m = map_of(sc, ds);
            if (!valid_at(m, x + st * dx, y + st * dy)) return 1'b0;
            if (ds == 0 && dy == 0 && dx == 0) continue;
            if (!(c > v_at(m, x + st * dx, y + st * dy))) return 1'b0;
          end
        end
      end
      return 1'b1;
    endfunction

    function longint nb(int sc, int x, int y, int ds, int dy, int dx);
      int st = SCALE_STEP[sc];
      return v_at(map_of(sc, ds), x + st * dx, y + st * dy);
    endfunction

    // Fixed-point sub-pixel solve; returns 0 when the maximum is rejected
    function bit refine(int sc, int x, int y, output longint delta[3]);
      longint c = nb(sc, x, y, 0, 0, 0);
      longint g[3], a[3], bxy, bxs, bys;
      longint mm[3][3], r[3], mp[3][3], rp[3], cf[3][3], cp[3][3], det, num[3];
      longint m1, m2, d, n;
      int e1, e2, k;
      g[0] = nb(sc, x, y, 0, 0, 1) - nb(sc, x, y, 0, 0, -1);
      g[1] = nb(sc, x, y, 0, 1, 0) - nb(sc, x, y, 0, -1, 0);
      g[2] = nb(sc, x, y, 1, 0, 0) - nb(sc, x, y, -1, 0, 0);
      a[0] = nb(sc, x, y, 0, 0, 1) + nb(sc, x, y, 0, 0, -1) - 2 * c;
      a[1] = nb(sc, x, y, 0, 1, 0) + nb(sc, x, y, 0, -1, 0) - 2 * c;
      a[2] = nb(sc, x, y, 1, 0, 0) + nb(sc, x, y, -1, 0, 0) - 2 * c;
      bxy = nb(sc, x, y, 0, 1, 1) - nb(sc, x, y, 0, 1, -1) - nb(sc, x, y, 0, -1, 1) +
          nb(sc, x, y, 0, -1, -1);
      bxs = nb(sc, x, y, 1, 0, 1) - nb(sc, x, y, 1, 0, -1) - nb(sc, x, y, -1, 0, 1) +
          nb(sc, x, y, -1, 0, -1);
      bys = nb(sc, x, y, 1, 1, 0) - nb(sc, x, y, 1, -1, 0) - nb(sc, x, y, -1, 1, 0) +
          nb(sc, x, y, -1, -1, 0);
      mm[0][0] = 4 * a[0];
      mm[1][1] = 4 * a[1];
      mm[2][2] = 4 * a[2];
      mm[0][1] = bxy;
      mm[1][0] = bxy;
      mm[0][2] = bxs;
      mm[2][0] = bxs;
      mm[1][2] = bys;
      mm[2][1] = bys;
      for (int i = 0; i < 3; i++) r[i] = -2 * g[i];

      // Normalize the system
      m1 = 0;
      for (int i = 0; i < 3; i++) begin
        for (int j = i; j < 3; j++) if (labs(mm[i][j]) > m1) m1 = labs(mm[i][j]);
        if (labs(r[i]) > m1) m1 = labs(r[i]);
      end
      e1 = bitlen(m1) - 15;
      if (e1 < 0) e1 = 0;
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 3; j++) mp[i][j] = mm[i][j] >>> e1;
        rp[i] = r[i] >>> e1;
      end

      // Cofactors
      cf[0][0] = mp[1][1] * mp[2][2] - mp[1][2] * mp[1][2];
      cf[1][1] = mp[0][0] * mp[2][2] - mp[0][2] * mp[0][2];
      cf[2][2] = mp[0][0] * mp[1][1] - mp[0][1] * mp[0][1];
      cf[0][1] = mp[0][2] * mp[1][2] - mp[0][1] * mp[2][2];
      cf[0][2] = mp[0][1] * mp[1][2] - mp[0][2] * mp[1][1];
      cf[1][2] = mp[0][1] * mp[0][2] - mp[0][0] * mp[1][2];
      cf[1][0] = cf[0][1];
      cf[2][0] = cf[0][2];
      cf[2][1] = cf[1][2];
      m2 = 0;
      for (int i = 0; i < 3; i++)
      for (int j = 0; j < 3; j++) if (labs(cf[i][j]) > m2) m2 = labs(cf[i][j]);
      e2 = bitlen(m2) - 15;
      if (e2 < 0) e2 = 0;
      for (int i = 0; i < 3; i++) for (int j = 0; j < 3; j++) cp[i][j] = cf[i][j] >>> e2;

      // Determinant and numerators
      det = mp[0][0] * cp[0][0] + mp[0][1] * cp[0][1] + mp[0][2] * cp[0][2];
      for (int i = 0; i < 3; i++) num[i] = cp[i][0] * rp[0] + cp[i][1] * rp[1] + cp[i][2] * rp[2];
      if (!(det < 0)) return 1'b0;
      for (int i = 0; i < 3; i++) if (2 * labs(num[i]) > labs(det)) return 1'b0;

      // Quotients in 1/256 sample
      k = bitlen(labs(det)) - 16;
      d = (k >= 0) ? (labs(det) >> k) : (labs(det) << -k);
      for (int i = 0; i < 3; i++) begin
        longint q;
        n = (k >= 0) ? (labs(num[i]) >> k) : (labs(num[i]) << -k);
        q = (256 * n) / d;
        delta[i] = (num[i] > 0) ? -q : q;
      end
      return 1'b1;
    endfunction

    // Scaled integral with the store's border rule
    function longint sii(int sc, int u, int v);
      int s0 = sc + 2;
      int cols = (fw + s0 - 1) / s0;
      int rows = (fh + s0 - 1) / s0;
      int px, py;
      if (u < 0 || v < 0) return 0;
      if (u > cols - 1) u = cols - 1;
      if (v > rows - 1) v = rows - 1;
      px = (u == cols - 1) ? fw - 1 : s0 * u + s0 - 1;
      py = (v == rows - 1) ? fh - 1 : s0 * v + s0 - 1;
      return integ[py*fw+px];
    endfunction

    // Side-2 Haar pair, stored for columns -1 .. C-1 and rows -1 .. R-1, zero elsewhere
    function void haar(int sc, int u, int v, output longint hx, output longint hy);
      int s0 = sc + 2;
      int cols = (fw + s0 - 1) / s0;
      int rows = (fh + s0 - 1) / s0;
      hx = 0;
      hy = 0;
      if (u < -1 || v < -1 || u > cols - 1 || v > rows - 1) return;
      hx = sii(sc, u + 1, v + 1) - 2 * sii(sc, u, v + 1) + sii(sc, u - 1, v + 1) -
          sii(sc, u + 1, v - 1) + 2 * sii(sc, u, v - 1) - sii(sc, u - 1, v - 1);
      hy = sii(sc, u + 1, v + 1) - sii(sc, u - 1, v + 1) - 2 * sii(sc, u + 1, v) +
          2 * sii(sc, u - 1, v) + sii(sc, u + 1, v - 1) - sii(sc, u - 1, v - 1);
      hx = wrap(hx, 16);
      hy = wrap(hy, 16);
    endfunction

    // Orientation lane: 2**(2 SMP_FRAC_W) times the interpolated integral, modulo 2**SII_IW
    function longint sii_lane(int sc, longint pu, longint pv);
      longint col = pu >>> SMP_FRAC_W;
      longint row = pv >>> SMP_FRAC_W;
      longint fu = pu & (SMP_ONE - 1);
      longint fv = pv & (SMP_ONE - 1);
      longint t0, t1;
      if (row <= -2 || col <= -2) return 0;
      t0 = (SMP_ONE - fu) * sii(sc, int'(col), int'(row)) +
          fu * sii(sc, int'(col) + 1, int'(row));
      t1 = (SMP_ONE - fu) * sii(sc, int'(col), int'(row) + 1) +
          fu * sii(sc, int'(col) + 1, int'(row) + 1);
      return wrap((SMP_ONE - fv) * t0 + fv * t1, SII_IW);
    endfunction

    // Descriptor lane: interpolated Haar pair in 1/256, rounded half up
    function void haar_lane(int sc, longint pu, longint pv, output longint hx, output longint hy);
      longint col = pu >>> SMP_FRAC_W;
      longint row = pv >>> SMP_FRAC_W;
      longint fu = pu & (SMP_ONE - 1);
      longint fv = pv & (SMP_ONE - 1);
      longint h[2][2][2];
      hx = 0;
      hy = 0;
      if (row <= -3 || col <= -3) return;
      for (int i = 0; i < 2; i++)
      for (int j = 0; j < 2; j++) haar(sc, int'(col) + j, int'(row) + i, h[0][i][j], h[1][i][j]);
      hx = interp_haar(h[0][0][0], h[0][0][1], h[0][1][0], h[0][1][1], fu, fv);
      hy = interp_haar(h[1][0][0], h[1][0][1], h[1][1][0], h[1][1][1], fu, fv);
    endfunction

    // Grid position of a 12.4 coordinate in 1/256 cell, as admission uses it
    function longint to_scaled(int coord, int sc);
      return fdiv(16 * longint'(coord + 8), sc + 2) - 256;
    endfunction

    // Lane position of a 12.4 coordinate in 1/4096 cell
    function longint to_grid(int coord, int sc);
      return fdiv(longint'(coord + 8) << (SMP_FRAC_W - 4), sc + 2) - SMP_ONE;
    endfunction

    function void orient(bs_tlm_point p);
      longint u = to_grid(p.x, p.scale);
      longint v = to_grid(p.y, p.scale);
      longint lat[15][15];
      longint bx[36], by[36];
      longint best_m, sx_best, sy_best, cx, cy, z;
      for (int b = -7; b <= 7; b++) begin
        for (int a = -7; a <= 7; a++) begin
          longint row = (v + SMP_ONE * b) >>> SMP_FRAC_W;
          longint col = (u + SMP_ONE * a) >>> SMP_FRAC_W;
          lat[b+7][a+7] = wrap(sii_lane(p.scale, u + SMP_ONE * a, v + SMP_ONE * b), ORI_L_W);
          if (row > -2 && col > -2 && row + 1 > p.sii_row_max) p.sii_row_max = int'(row + 1);
        end
      end
      foreach (bx[k]) begin
        bx[k] = 0;
        by[k] = 0;
      end
      for (int j = -5; j <= 5; j++) begin
        for (int i = -5; i <= 5; i++) begin
          longint hx, hy, g, dx, dy, zc, c1, c2;
          int bin;
          if (i * i + j * j >= 36) continue;
          hx = lat[j+9][i+9] - 2 * lat[j+9][i+7] + lat[j+9][i+5]
             - lat[j+5][i+9] + 2 * lat[j+5][i+7] - lat[j+5][i+5];
          hy = lat[j+9][i+9] - lat[j+9][i+5] - 2 * (lat[j+7][i+9] - lat[j+7][i+5])
             + lat[j+5][i+9] - lat[j+5][i+5];
          hx = wrap(hx, ORI_L_W) >>> (2 * SMP_FRAC_W - 16);
          hy = wrap(hy, ORI_L_W) >>> (2 * SMP_FRAC_W - 16);
          g = ori_gauss(i * i + j * j);
          dx = (hx * g + (longint'(1) << 26)) >>> 27;
          dy = (hy * g + (longint'(1) << 26)) >>> 27;
          zc = cordic(hx >>> 8, hy >>> 8, c1, c2);
          bin = int'((36 * zc) >> 20);
          bx[bin] += dx;
          by[bin] += dy;
        end
      end
      best_m  = -1;
      sx_best = 0;
      sy_best = 0;
      for (int q = 0; q < 36; q++) begin
        longint sx = 0, sy = 0, m;
        for (int k = 0; k < 6; k++) begin
          sx += bx[(q+k)%36];
          sy += by[(q+k)%36];
        end
        m = sx * sx + sy * sy;
        if (m > best_m) begin
          best_m  = m;
          sx_best = sx;
          sy_best = sy;
        end
      end
      if (sx_best == 0 && sy_best == 0) begin
        p.angle = 0;
        p.cos_a = 16384;
        p.sin_a = 0;
        return;
      end
      z = cordic(sx_best, sy_best, cx, cy);
      p.angle = int'(((z + 8) >>> 4) & 65535);
      p.cos_a = int'((cx + 8) >>> 4);
      p.sin_a = int'((cy + 8) >>> 4);
    endfunction

    // Rows of a Haar lane read that reach the store: not above row -1, and with one of
    // the two columns inside -1 .. C-1
    function void note_haar_rows(bs_tlm_point p, longint pu, longint pv);
      int s0 = p.scale + 2;
      int cols = (fw + s0 - 1) / s0;
      longint row = pv >>> SMP_FRAC_W;
      longint col = pu >>> SMP_FRAC_W;
      if (row <= -3 || col <= -3 || col > cols - 1) return;
      if (row + 1 > p.haar_row_max) p.haar_row_max = int'(row + 1);
    endfunction

    function void describe(bs_tlm_point p);
      longint u0 = to_grid(p.x, p.scale);
      longint v0 = to_grid(p.y, p.scale);
      longint cc = p.cos_a;
      longint ss = p.sin_a;
      longint vs = to_scaled(p.y, p.scale);
      longint top_row = fdiv(vs - DESC_RADIUS_Q, 256);
      longint bottom_row = fdiv(vs + DESC_RADIUS_Q, 256) + 1;
      foreach (p.sums[n]) p.sums[n] = 0;
      for (int r = 0; r < 24; r++) begin
        for (int c = 0; c < 24; c++) begin
          int shift = DESC_POS_W - SMP_FRAC_W;
          longint half = longint'(1) << (shift - 1);
          longint au = (u0 <<< shift) + half + (2 * c - 23) * cc - (2 * r - 23) * ss;
          longint av = (v0 <<< shift) + half + (2 * c - 23) * ss + (2 * r - 23) * cc;
          longint hx, hy, rx, ry, req_v;
          req_v = wrap(av >>> shift, SMP_COORD_W);
          if ((req_v >>> SMP_FRAC_W) < top_row || (req_v >>> SMP_FRAC_W) + 1 > bottom_row)
            window_misses++;
          note_haar_rows(p, wrap(au >>> shift, SMP_COORD_W), req_v);
          haar_lane(p.scale, wrap(au >>> shift, SMP_COORD_W), req_v, hx, hy);
          rotate_haar(hx, hy, cc, ss, rx, ry);
          for (int i = 0; i < 4; i++) begin
            int t = r - 5 * i - 4;
            if (t < -4 || t > 4) continue;
            for (int j = 0; j < 4; j++) begin
              int s = c - 5 * j - 4;
              longint w, cx, cy;
              if (s < -4 || s > 4) continue;
              w  = (longint'(DESC_W[i][t+4]) * DESC_W[j][s+4] + 128) >> 8;
              cx = (w * rx + (longint'(1) << 14)) >>> 15;
              cy = (w * ry + (longint'(1) << 14)) >>> 15;
              p.sums[16*i+4*j+0] += cx;
              p.sums[16*i+4*j+1] += cy;
              p.sums[16*i+4*j+2] += labs(cx);
              p.sums[16*i+4*j+3] += labs(cy);
            end
          end
        end
      end
      foreach (p.sums[n]) p.sums[n] = wrap(p.sums[n], 32);
    endfunction

    function longint rsqrt_table(longint i);
      real r = 65536.0 / $sqrt((real'(i) + 0.5) / 128.0);
      return longint'($floor(r + 0.5));
    endfunction

    function void normalize(bs_tlm_point p);
      longint m = 0, a[64], b[64], q = 0, nn, y0, p2, e, yy, g;
      int ex, sh, k;
      foreach (p.sums[n]) m |= (p.sums[n] < 0) ? ~p.sums[n] : p.sums[n];
      // Block exponent: the largest sum keeps 17 bits, shifted up or down
      ex = (m == 0) ? 0 : bitlen(m) - 1;
      sh = ex - 16;
      foreach (a[n]) begin
        a[n] = (sh >= 0) ? (p.sums[n] >>> sh) : (p.sums[n] <<< -sh);
        b[n] = sat((a[n] + 2) >>> 2, 16);
        q += b[n] * b[n];
      end
      if (q == 0) begin
        foreach (p.desc[n]) p.desc[n] = 0;
        return;
      end
      k  = (bitlen(q) - 1) / 2;
      nn = (2 * k <= 30) ? (q << (30 - 2 * k)) : (q >> (2 * k - 30));
      y0 = rsqrt_table(nn >> 23);
      p2 = (y0 * y0) & 64'hffff_ffff;
      e  = (longint'(1) << 42) - (nn >> 10) * (p2 >> 10);
      e  = e >>> 21;
      yy = 256 * y0 + ((y0 * e) >>> 14);
      g  = ((yy << 15) - yy) >> 20;
      foreach (p.desc[n]) begin
        longint d = (a[n] * g + (longint'(1) << (5 + k))) >>> (6 + k);
        if (d > 32767) d = 32767;
        if (d < -32767) d = -32767;
        p.desc[n] = shortint'(d);
      end
    endfunction

    function void pack(bs_tlm_point p);
      int flags = (p.lap & 1) | ((p.upright & 1) << 1);
      foreach (p.rec[i]) p.rec[i] = 0;
      p.rec[0] = p.x[7:0];
      p.rec[1] = p.x[15:8];
      p.rec[2] = p.y[7:0];
      p.rec[3] = p.y[15:8];
      p.rec[4] = 8'(p.scale & 3);
      p.rec[5] = 8'(flags);
      p.rec[6] = p.angle[7:0];
      p.rec[7] = p.angle[15:8];
      for (int i = 0; i < 4; i++) p.rec[8+i] = 8'(p.response >> (8 * i));
      p.rec[12] = p.frame_num[7:0];
      p.rec[13] = p.frame_num[15:8];
      p.rec[14] = p.sigma[7:0];
      p.rec[15] = p.sigma[15:8];
      for (int n = 0; n < 64; n++) begin
        p.rec[16+2*n] = p.desc[n][7:0];
        p.rec[17+2*n] = p.desc[n][15:8];
      end
    endfunction

    // Cell bound i of n over size: floor(i * size / n)
    function int cell_index(int pos, int size, int n);
      int idx = 0;
      for (int i = 1; i < n; i++) if ((i * size) / n <= pos) idx++;
      return idx;
    endfunction

    // A frame that ended before its first complete row: no candidate, and the loop sees none
    function void run_empty_frame();
      longint d;
      longint u;
      last_points.delete();
      if (arm_pending) begin
        active = armed;
        arm_pending = 1'b0;
        th = active.th_init;
      end
      frame_th[frame_count] = th;
      d = -longint'(active.min_pts);
      u = th + (d >>> active.th_gain);
      if (u < active.th_min) u = active.th_min;
      if (u > active.th_max) u = active.th_max;
      th = u;
      frame_count++;
    endfunction

    function void run_frame(byte unsigned pix[], int width, int height, ref bs_tlm_point pts[$]);
      int gx, gy, cell_cap, admitted, lanes;
      int cell_count[256];
      bit new_epoch = 1'b0;
      bs_tlm_cfg cfg;

      // Frame start: an armed configuration starts a new epoch
      if (arm_pending) begin
        active = armed;
        arm_pending = 1'b0;
        new_epoch = 1'b1;
      end
      cfg = active;
      if (new_epoch) th = cfg.th_init;
      frame_th[frame_count] = th;
      fw = width;
      fh = height;
      build_integral(pix);
      build_maps();

      gx = (cfg.grid_x == 0) ? 1 : (cfg.grid_x > 16 ? 16 : cfg.grid_x);
      gy = (cfg.grid_y == 0) ? 1 : (cfg.grid_y > 16 ? 16 : cfg.grid_y);
      cell_cap = (cfg.max_pts + gx * gy - 1) / (gx * gy);
      foreach (cell_count[i]) cell_count[i] = 0;
      admitted = 0;
      lanes = (det_lanes < 1) ? 1 : det_lanes;

      // Maxima, keyed by the detector beat that completes their neighbourhood: row y + 1
      // and column x + 1 for octave 1, row y + 2 and column x + 2 for octave 2, and octave
      // 1 first within a beat
      found.delete();
      for (int sc = 0; sc < 4; sc++) begin
        int octave = sc / 2;
        int st = SCALE_STEP[sc];
        if (octave == 1 && !octave2_en) continue;
        for (int y = 0; y < fh; y++) begin
          for (int x = 0; x < fw; x++) begin
            longint delta[3];
            longint order;
            bs_tlm_point p;
            if (!is_max(sc, x, y)) continue;
            if (!refine(sc, x, y, delta)) continue;
            if (!(longint'(unsigned'(resp[SCALE_MAP[sc]][y*fw+x])) > (th & 64'hffff_ffff)))
              continue;
            p = new();
            p.stream = stream;
            p.frame_num = frame_count & 16'hffff;
            p.scale = sc;
            p.x = int'(16 * x + ((delta[0] * st + 8) >>> 4)) & 16'hffff;
            p.y = int'(16 * y + ((delta[1] * st + 8) >>> 4)) & 16'hffff;
            p.sigma = int'(SIGMA_C[sc] + ((delta[2] * SIGMA_D[sc] + 128) >>> 8)) & 16'hffff;
            p.response = longint'(unsigned'(resp[SCALE_MAP[sc]][y*fw+x]));
            p.lap = lapm[SCALE_MAP[sc]][y*fw+x];
            p.upright = (!orient_en || cfg.upright != 0) ? 1 : 0;
            order = longint'(y + st) * 8192 + (x + st) / lanes;
            order = ((order * 2 + octave) * 8192 + x) * 4 + sc;
            found[order] = p;
          end
        end
      end

      // Admission caps in candidate order
      last_points.delete();
      foreach (found[order]) begin
        bs_tlm_point p = found[order];
        int cell_number = cell_index(
            p.y >> 4, cfg.height, gy
        ) * gx + cell_index(
            p.x >> 4, cfg.width, gx
        );
        p.grid_cell = cell_number;
        if (cell_count[cell_number] >= cell_cap || admitted >= cfg.max_pts) begin
          p.capped = 1'b1;
          p.cap_reason = (cell_count[cell_number] >= cell_cap) ? 1 : 2;
        end else begin
          p.capped = 1'b0;
          cell_count[cell_number]++;
          admitted++;
        end

        // Capped points get their record too, because a queue-full rejection ahead of
        // them frees cap room in the block that the model cannot see.
        if (p.upright) begin
          p.angle = 0;
          p.cos_a = 16384;
          p.sin_a = 0;
        end else begin
          orient(p);
        end
        describe(p);
        normalize(p);
        pack(p);
        pts.push_back(p);
        last_points.push_back(p);
      end

      // Threshold for the next frame
      begin
        longint d = longint'(admitted) - cfg.min_pts;
        longint u = th + (d >>> cfg.th_gain);
        if (u < cfg.th_min) u = cfg.th_min;
        if (u > cfg.th_max) u = cfg.th_max;
        th = u;
      end
      frame_count++;
    endfunction
  endclass

  // Frame ends at the Haar side of one stream's stores
  localparam int END_PLACES = 4;
  localparam int CLOSE_WHOLE = 0;
  localparam int CLOSE_REPLAYED = 1;
  localparam int CLOSE_STOPPED = 2;
  localparam int CLOSE_UNREPLAYED = 3;
  localparam int CLOSE_DISPLACED = 4;

  // One frame as the store sees it, with its closure at every scale
  class bs_tlm_store_frame;
    int frame_num;
    int tag;
    int width;
    int height;
    int rows;
    bit cut;
    longint sof_cycle;
    longint eof_cycle;
    bit ended;
    // Sequence numbers, modulo 2**16 like the store's
    int fbase[4];
    int rf[4];
    int last_seq[4];
    // Closure: how, the cycle from which it is visible (earliest and latest, because the
    // model does not time the Haar events of queued rows), and whether the frame table
    // still names this frame then
    int kind[4];
    longint close_first[4];
    longint close_last[4];
    bit visible[4];
    // Clear where the untimed events could change the outcome
    bit kind_certain[4];
    bit visible_certain[4];
    // Refused at a scale: it started while four ends of earlier frames waited there
    bit refused[4];
    bit refused_certain[4];

    function int cols(int sc);
      return (width + sc + 1) / (sc + 2);
    endfunction

    // Last Haar row that becomes live, -1 for none
    function int last_haar_row(int sc);
      if (kind[sc] == CLOSE_WHOLE || kind[sc] == CLOSE_REPLAYED) return rf[sc] - 1;
      return rf[sc] - 2;
    endfunction

    function string kind_name(int sc);
      case (kind[sc])
        CLOSE_WHOLE: return "whole";
        CLOSE_REPLAYED: return "replayed";
        CLOSE_STOPPED: return "replay stopped";
        CLOSE_UNREPLAYED: return "not replayed";
        default: return "displaced";
      endcase
    endfunction
  endclass

  // The Haar side of one scale takes one frame end at a time. A cut frame's end starts a
  // replay of its last row, and the ends that arrive meanwhile wait, four at most. The
  // Haar events of the waiting frames are not timed: run without them they give the
  // earliest closures, and run with every event of a frame queued just before its end
  // they give the latest.
  class bs_tlm_store_ends;
    int stream;
    bs_tlm_store_frame frames[$];

    function new(int stream);
      this.stream = stream;
    endfunction

    function void reset();
      frames.delete();
    endfunction

    // Start and end tokens on the store's integral input
    function void start(int frame_num, int tag, int width, int height, longint cycle);
      bs_tlm_store_frame frame = new();
      frame.frame_num = frame_num;
      frame.tag = tag;
      frame.width = width;
      frame.height = height;
      frame.sof_cycle = cycle;
      frame.ended = 1'b0;
      for (int sc = 0; sc < 4; sc++) begin
        if (frames.size() == 0) frame.fbase[sc] = 2;
        else begin
          bs_tlm_store_frame previous = frames[$];
          frame.fbase[sc] = (previous.fbase[sc] + previous.rf[sc] + 2) & 16'hffff;
        end
        frame.rf[sc] = 0;
      end
      frames.push_back(frame);
    endfunction

    // rows counts the complete lines. A cut frame keeps its complete sampled lines.
    function void finish(int rows, longint cycle);
      bs_tlm_store_frame frame;
      if (frames.size() == 0) return;
      frame = frames[$];
      frame.rows = rows;
      frame.cut = rows < frame.height;
      frame.eof_cycle = cycle;
      frame.ended = 1'b1;
      for (int sc = 0; sc < 4; sc++) begin
        int s0 = sc + 2;
        int grid_rows = (frame.height + s0 - 1) / s0;
        frame.rf[sc] = frame.cut ? rows / s0 : grid_rows;
        if (frame.rf[sc] > grid_rows - 1 && frame.cut) frame.rf[sc] = grid_rows - 1;
        frame.last_seq[sc] = (frame.fbase[sc] + frame.rf[sc] - 1) & 16'hffff;
      end
    endfunction

    // Haar events a frame can send at one scale: a row start and at most C + 1 samples
    // for every sampled line it began, and the flushed row's start
    function int events_max(bs_tlm_store_frame frame, int sc);
      int s0 = sc + 2;
      int lines = frame.cut ? frame.rows + 1 : frame.height;
      return (lines / s0 + 2) * (frame.cols(sc) + 3);
    endfunction

    function void run();
      for (int sc = 0; sc < 4; sc++) begin
        longint first[$];
        longint last[$];
        int kinds[$];
        int kinds_late[$];
        bit refusals[$];
        bit refusals_late[$];
        simulate(sc, 1'b0, first, kinds, refusals);
        simulate(sc, 1'b1, last, kinds_late, refusals_late);
        foreach (frames[i]) begin
          bs_tlm_store_frame frame = frames[i];
          frame.kind[sc] = kinds[i];
          frame.kind_certain[sc] = kinds[i] == kinds_late[i];
          frame.refused[sc] = refusals[i];
          frame.refused_certain[sc] = refusals[i] == refusals_late[i];

          // A refused frame keeps no row, and the frames after it move up
          if (i > 0) frame.fbase[sc] = (frames[i-1].fbase[sc] + frames[i-1].rf[sc] + 2) & 16'hffff;
          if (frame.refused[sc]) frame.rf[sc] = 0;
          if (frame.ended) frame.last_seq[sc] = (frame.fbase[sc] + frame.rf[sc] - 1) & 16'hffff;
          frame.close_first[sc] = first[i] < last[i] ? first[i] : last[i];
          frame.close_last[sc] = first[i] < last[i] ? last[i] : first[i];

          // A later frame of the same tag that started before the closure keeps the table
          frame.visible[sc] = 1'b1;
          frame.visible_certain[sc] = 1'b1;
          for (int j = i + 1; j < frames.size(); j++) begin
            longint switch_cycle = frames[j].sof_cycle + 2;
            if (frames[j].tag != frame.tag) continue;
            if (switch_cycle < frame.close_first[sc] - 2) frame.visible[sc] = 1'b0;
            else if (switch_cycle <= frame.close_last[sc] + 2) frame.visible_certain[sc] = 1'b0;
          end
        end
      end
    endfunction

    // Cycle by cycle from the first end. An end arrives at the Haar side at +3 of its
    // token and counts as waiting from the next cycle to the cycle in which it is taken.
    // For the refusal of a frame, counted in cycle +1 of its start token, an end waits from
    // the cycle after its own token instead.
    protected function void simulate(int sc, bit with_events, ref longint close[$],
                                     ref int kinds[$], ref bit refusals[$]);
      int waiting[$];
      int rows[$];
      int next_start = 0;
      longint arrival[int];
      int events_left[int];
      int next_end = 0;
      int replaying = -1;
      int taking = -1;
      longint free_from = 0;
      longint busy_since = 0;
      longint cycle;
      longint stop_after;
      close.delete();
      kinds.delete();
      refusals.delete();
      foreach (frames[i]) begin
        close.push_back(-1);
        kinds.push_back(CLOSE_WHOLE);
        refusals.push_back(1'b0);
        rows.push_back(frames[i].rf[sc]);
      end
      while (next_end < frames.size() && !frames[next_end].ended) next_end++;
      if (next_end >= frames.size()) return;
      cycle = frames[next_end].eof_cycle + 3;
      stop_after = frames[$].eof_cycle + 100000;
      while (cycle < stop_after) begin
        int counted = 0;
        bit full;

        // Ends counted in this cycle, the one taken in it included
        foreach (waiting[w]) if (arrival[waiting[w]] < cycle) counted++;
        full = counted >= END_PLACES;

        // Starts decided in this cycle. Starts passed over while nothing waited are stored.
        while (next_start < frames.size() && frames[next_start].sof_cycle + 1 <= cycle) begin
          if (frames[next_start].sof_cycle + 1 == cycle) begin
            int held = waiting.size();
            for (int j = next_end; j < next_start; j++)
              if (frames[j].ended && frames[j].eof_cycle + 1 <= cycle) held++;
            if (held >= END_PLACES) begin
              refusals[next_start] = 1'b1;
              rows[next_start] = 0;
            end
          end
          next_start++;
        end

        // A replay stops in the first full cycle and closes 11 cycles later
        if (replaying >= 0 && full) begin
          kinds[replaying] = CLOSE_STOPPED;
          close[replaying] = cycle + 11;
          free_from = cycle + 13;
          replaying = -1;
        end

        // New ends, in token order. One that finds four waiting displaces the newest.
        while (next_end < frames.size() && frames[next_end].ended &&
               frames[next_end].eof_cycle + 3 == cycle) begin
          events_left[next_end] = 0;
          // The displaced frame's queued events stay ahead of the displacing end
          if (counted >= END_PLACES) begin
            int newest = waiting.pop_back();
            kinds[newest] = CLOSE_DISPLACED;
            close[newest] = cycle + 1;
            events_left[next_end] += events_left[newest];
          end
          // Only events that came while the Haar side was busy can wait before the end, and a
          // refused frame sends none
          if (with_events && !refusals[next_end] &&
              (waiting.size() > 0 || replaying >= 0 || cycle < free_from)) begin
            bs_tlm_store_frame frame = frames[next_end];
            longint since = frame.sof_cycle > busy_since ? frame.sof_cycle : busy_since;
            longint span = frame.eof_cycle + 3 - since;
            int most = events_max(frame, sc);
            events_left[next_end] += span < 0 ? 0 : (span < most ? int'(span) : most);
          end
          waiting.push_back(next_end);
          arrival[next_end] = cycle;
          next_end++;
        end

        // The Haar side takes the oldest end once it is free and its events have left.
        // The late run takes it one cycle later, which covers both readings of "from the
        // cycle after the Haar side is free".
        if (replaying < 0 && cycle >= free_from + longint'(with_events) && waiting.size() > 0) begin
          int head = waiting[0];
          if (events_left[head] > 0) begin
            events_left[head]--;
          end else begin
            bs_tlm_store_frame frame = frames[head];
            void'(waiting.pop_front());
            busy_since = cycle;
            if (frame.cut && rows[head] >= 1 && !full) begin
              replaying   = head;
              kinds[head] = CLOSE_REPLAYED;
              close[head] = cycle + frame.cols(sc) + 12;
              free_from   = cycle + frame.cols(sc) + 14;
            end else begin
              kinds[head] = frame.cut && rows[head] >= 1 ? CLOSE_UNREPLAYED : CLOSE_WHOLE;
              close[head] = cycle + 9;
              free_from   = cycle + 11;
            end
          end
        end

        // A replay that was not stopped ends with its closure
        if (replaying >= 0 && cycle >= close[replaying]) replaying = -1;
        if (replaying < 0 && waiting.size() == 0 && cycle >= free_from &&
            (next_end >= frames.size() || !frames[next_end].ended))
          break;
        if (replaying < 0 && waiting.size() == 0 && cycle >= free_from)
          cycle = frames[next_end].eof_cycle + 3;
        else cycle++;
      end
    endfunction
  endclass

endpackage
