// Reference model of the detection front end, written from the specification: integral
// image, six box-filter responses, 3x3x3 maxima and the normalized sub-pixel solve.
package fe_model_pkg;

  typedef struct {
    int     scale;
    int     x;
    int     y;
    int     sigma;
    longint response;
    bit     lap;
  } fe_cand_t;

  localparam int MAPS = 6;

  function automatic int fsize(int m);
    int sizes[6] = '{9, 15, 21, 27, 39, 51};
    return sizes[m];
  endfunction

  function automatic int fmult(int m);
    int mults[6] = '{25891, 18641, 19022, 23014, 22061, 25801};
    return mults[m];
  endfunction

  function automatic int fshift(int m);
    int shifts[6] = '{13, 14, 15, 16, 17, 18};
    return shifts[m];
  endfunction

  function automatic int bitlen(longint v);
    int n;
    n = 0;
    while (v != 0) begin
      n++;
      v = v >> 1;
    end
    return n;
  endfunction

  function automatic longint absl(longint v);
    return (v < 0) ? -v : v;
  endfunction

  class fe_model;
    int width;
    int height;
    int rows;
    byte unsigned pix[][];
    longint integral[][];
    longint resp[][][];
    bit lap[][][];
    bit ok[][][];
    fe_cand_t cands[$];

    function new(int width, int height);
      this.width = width;
      this.height = height;
      this.rows = height;
      pix = new[height];
      foreach (pix[y]) pix[y] = new[width];
    endfunction

    // Integral with zero above and left of the frame, clamped right and below
    function longint ii(int x, int y);
      if (x < 0 || y < 0) return 0;
      if (x >= width) x = width - 1;
      if (y >= rows) y = rows - 1;
      return integral[y][x];
    endfunction

    function void build_integral();
      integral = new[rows];
      for (int y = 0; y < rows; y++) begin
        longint row_sum;
        integral[y] = new[width];
        row_sum = 0;
        for (int x = 0; x < width; x++) begin
          row_sum += pix[y][x];
          integral[y][x] = row_sum + ((y > 0) ? integral[y-1][x] : 0);
        end
      end
    endfunction

    function longint box(int x0, int x1, int y0, int y1);
      return ii(x1, y1) - ii(x0 - 1, y1) - ii(x1, y0 - 1) + ii(x0 - 1, y0 - 1);
    endfunction

    function void response(int m, int x, int y, output longint r, output bit lp);
      int size, l, rad, h;
      longint dxx, dyy, dxy, nxx, nyy, nxy, w;
      size = fsize(m);
      l = size / 3;
      rad = (size - 1) / 2;
      h = (l - 1) / 2;
      dyy = box(x - l + 1, x + l - 1, y - rad, y + rad) -
          3 * box(x - l + 1, x + l - 1, y - h, y + h);
      dxx = box(x - rad, x + rad, y - l + 1, y + l - 1) -
          3 * box(x - h, x + h, y - l + 1, y + l - 1);
      dxy = box(x - l, x - 1, y - l, y - 1) + box(x + 1, x + l, y + 1, y + l) -
          box(x + 1, x + l, y - l, y - 1) - box(x - l, x - 1, y + 1, y + l);
      nxx = (dxx * fmult(m) + (longint'(1) << (fshift(m) - 1))) >>> fshift(m);
      nyy = (dyy * fmult(m) + (longint'(1) << (fshift(m) - 1))) >>> fshift(m);
      nxy = (dxy * fmult(m) + (longint'(1) << (fshift(m) - 1))) >>> fshift(m);
      w = (nxy * 934 + 512) >>> 10;
      r = nxx * nyy - w * w;
      lp = (nxx + nyy) < 0;
    endfunction

    function void build_responses();
      resp = new[MAPS];
      lap  = new[MAPS];
      ok   = new[MAPS];
      for (int m = 0; m < MAPS; m++) begin
        int rad;
        rad = (fsize(m) - 1) / 2;
        resp[m] = new[rows];
        lap[m] = new[rows];
        ok[m] = new[rows];
        for (int y = 0; y < rows; y++) begin
          resp[m][y] = new[width];
          lap[m][y]  = new[width];
          ok[m][y]   = new[width];
          for (int x = 0; x < width; x++) begin
            ok[m][y][x] = (x >= rad) && (x + rad <= width - 1) && (y >= rad)
                && (y + rad <= rows - 1) && (m < 4 || (x % 2 == 0 && y % 2 == 0));
            if (ok[m][y][x]) begin
              response(m, x, y, resp[m][y][x], lap[m][y][x]);
            end
          end
        end
      end
    endfunction

    // Response of map m at (x, y), or invalid outside the emitted rows and the frame
    function bit get(int m, int x, int y, output longint v);
      v = 0;
      if (x < 0 || x >= width || y < 10 || y > rows - 11) return 0;
      v = resp[m][y][x];
      return ok[m][y][x];
    endfunction

    function void refine(longint v[3][3][3], int scale, int x, int y, int st, bit lp,
                         bit octave2_en);
      longint g[3], a[3], b[3], mm[3][3], r[3], mp[3][3], rp[3], c[3][3], cp[3][3];
      longint det, num[3], mag, dabs, nabs[3], d, n[3], q[3], delta[3];
      int e1, e2, k;
      fe_cand_t cand;
      longint   cc;
      cc = v[1][1][1];
      g[0] = v[1][1][2] - v[1][1][0];
      g[1] = v[1][2][1] - v[1][0][1];
      g[2] = v[2][1][1] - v[0][1][1];
      a[0] = v[1][1][2] + v[1][1][0] - 2 * cc;
      a[1] = v[1][2][1] + v[1][0][1] - 2 * cc;
      a[2] = v[2][1][1] + v[0][1][1] - 2 * cc;
      b[0] = v[1][2][2] - v[1][2][0] - v[1][0][2] + v[1][0][0];
      b[1] = v[2][1][2] - v[2][1][0] - v[0][1][2] + v[0][1][0];
      b[2] = v[2][2][1] - v[2][0][1] - v[0][2][1] + v[0][0][1];
      mm[0][0] = 4 * a[0];
      mm[1][1] = 4 * a[1];
      mm[2][2] = 4 * a[2];
      mm[0][1] = b[0];
      mm[1][0] = b[0];
      mm[0][2] = b[1];
      mm[2][0] = b[1];
      mm[1][2] = b[2];
      mm[2][1] = b[2];
      for (int i = 0; i < 3; i++) r[i] = -2 * g[i];
      mag = 0;
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 3; j++) if (absl(mm[i][j]) > mag) mag = absl(mm[i][j]);
        if (absl(r[i]) > mag) mag = absl(r[i]);
      end
      e1 = bitlen(mag) - 15;
      if (e1 < 0) e1 = 0;
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 3; j++) mp[i][j] = mm[i][j] >>> e1;
        rp[i] = r[i] >>> e1;
      end
      c[0][0] = mp[1][1] * mp[2][2] - mp[1][2] * mp[1][2];
      c[1][1] = mp[0][0] * mp[2][2] - mp[0][2] * mp[0][2];
      c[2][2] = mp[0][0] * mp[1][1] - mp[0][1] * mp[0][1];
      c[0][1] = mp[0][2] * mp[1][2] - mp[0][1] * mp[2][2];
      c[0][2] = mp[0][1] * mp[1][2] - mp[0][2] * mp[1][1];
      c[1][2] = mp[0][1] * mp[0][2] - mp[0][0] * mp[1][2];
      c[1][0] = c[0][1];
      c[2][0] = c[0][2];
      c[2][1] = c[1][2];
      mag = 0;
      for (int i = 0; i < 3; i++)
      for (int j = 0; j < 3; j++) if (absl(c[i][j]) > mag) mag = absl(c[i][j]);
      e2 = bitlen(mag) - 15;
      if (e2 < 0) e2 = 0;
      for (int i = 0; i < 3; i++) for (int j = 0; j < 3; j++) cp[i][j] = c[i][j] >>> e2;
      det = mp[0][0] * cp[0][0] + mp[0][1] * cp[0][1] + mp[0][2] * cp[0][2];
      for (int i = 0; i < 3; i++) num[i] = cp[i][0] * rp[0] + cp[i][1] * rp[1] + cp[i][2] * rp[2];
      if (det >= 0) return;
      dabs = -det;
      for (int i = 0; i < 3; i++) begin
        nabs[i] = absl(num[i]);
        if (2 * nabs[i] > dabs) return;
      end
      k = bitlen(dabs) - 16;
      d = (k >= 0) ? (dabs >> k) : (dabs << -k);
      for (int i = 0; i < 3; i++) begin
        n[i] = (k >= 0) ? (nabs[i] >> k) : (nabs[i] << -k);
        q[i] = (256 * n[i]) / d;
        delta[i] = (num[i] > 0) ? -q[i] : q[i];
      end
      cand.scale = scale;
      cand.x = 16 * x + ((delta[0] * st + 8) >>> 4);
      cand.y = 16 * y + ((delta[1] * st + 8) >>> 4);
      begin
        int sc[4] = '{512, 717, 922, 1331};
        int ds[4] = '{205, 205, 410, 410};
        cand.sigma = sc[scale] + ((delta[2] * ds[scale] + 128) >>> 8);
      end
      cand.response = cc;
      cand.lap = lp;
      cands.push_back(cand);
    endfunction

    // Maxima of one octave at centre (x, y) of map m
    function void peak(int m_lo, int m_mid, int m_hi, int scale, int x, int y, int st,
                       bit octave2_en);
      longint v[3][3][3];
      int maps[3];
      bit all_ok;
      longint c;
      maps   = '{m_lo, m_mid, m_hi};
      all_ok = 1;
      for (int s = 0; s < 3; s++)
      for (int r = 0; r < 3; r++)
      for (int q = 0; q < 3; q++)
      if (!get(maps[s], x + st * (q - 1), y + st * (r - 1), v[s][r][q])) all_ok = 0;
      if (!all_ok) return;
      c = v[1][1][1];
      if (c <= 0) return;
      for (int s = 0; s < 3; s++)
      for (int r = 0; r < 3; r++)
      for (int q = 0; q < 3; q++) if (!(s == 1 && r == 1 && q == 1) && v[s][r][q] >= c) return;
      refine(v, scale, x, y, st, lap[m_mid][y][x], octave2_en);
    endfunction

    // Candidates of the frame, per scale in raster order, before the threshold
    function void run(bit octave2_en);
      build_integral();
      build_responses();
      cands.delete();
      for (int y = 0; y < rows; y++) begin
        for (int x = 0; x < width; x++) begin
          peak(0, 1, 2, 0, x, y, 1, octave2_en);
          peak(1, 2, 3, 1, x, y, 1, octave2_en);
          if (octave2_en && x % 2 == 0 && y % 2 == 0) begin
            peak(1, 3, 4, 2, x, y, 2, octave2_en);
            peak(3, 4, 5, 3, x, y, 2, octave2_en);
          end
        end
      end
    endfunction
  endclass

endpackage
