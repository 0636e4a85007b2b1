// Frames, store contents and the reference model of the orientation testbench
package tb_ori_pkg;
  import bs_pkg::*;

  localparam int TB_STREAMS = 2;
  localparam int MAX_W = 192;
  localparam int MAX_H = 160;

  // Frames and their integral images, per stream
  int unsigned pixel[TB_STREAMS][MAX_H][MAX_W];
  longint integral[TB_STREAMS][MAX_H][MAX_W];
  int width[TB_STREAMS];
  int height[TB_STREAMS];

  // Store rows reported as not live, per stream and scale
  int lost_row[TB_STREAMS][NUM_SCALES];

  function automatic void build_integral(int stream);
    for (int y = 0; y < height[stream]; y++) begin
      longint row_sum = 0;
      for (int x = 0; x < width[stream]; x++) begin
        row_sum += longint'(pixel[stream][y][x]);
        integral[stream][y][x] = row_sum + ((y > 0) ? integral[stream][y-1][x] : 0);
      end
    end
  endfunction

  // Scaled integral at grid point (u, v): pixels outside the frame count as zero
  function automatic longint sii(int stream, int scale, int u, int v);
    int s0 = scale + 2;
    int x;
    int y;
    if (u < 0 || v < 0) return 0;
    x = s0 * u + s0 - 1;
    y = s0 * v + s0 - 1;
    if (x > width[stream] - 1) x = width[stream] - 1;
    if (y > height[stream] - 1) y = height[stream] - 1;
    return integral[stream][y][x];
  endfunction

  // Haar store word at grid point (u, v): any 16-bit values do for the lane test, zero
  // beyond the margin as the store's border rule has it
  function automatic logic [31:0] haar_word(int stream, int scale, int u, int v);
    logic [31:0] hash;
    if (u <= -2 || v <= -2) return '0;
    hash = 32'(u * 73856093) ^ 32'(v * 19349663) ^ 32'(stream * 83492791) ^ 32'(scale * 1640531);
    hash = hash ^ (hash >> 13);
    hash = hash * 32'd1274126177;
    hash = hash ^ (hash >> 16);
    return hash;
  endfunction

  // Sample position in 1/4096 cell: floor(256 (c + 8) / s0) - 4096
  function automatic int grid_position(int coord, int scale);
    return (256 * (coord + 8)) / (scale + 2) - 4096;
  endfunction

  // Reference interpolation of the descriptor lane, from the four weights, rounded half up
  // to HAARI_W - HAAR_W fraction bits
  function automatic logic [2*HAARI_W-1:0] haar_interp(int stream, int scale, int u, int v);
    int col = u >>> 12;
    int row = v >>> 12;
    longint fu = longint'(u & 4095);
    longint fv = longint'(v & 4095);
    int shift = 24 - (HAARI_W - HAAR_W);
    logic [2*HAARI_W-1:0] result;
    for (int c = 0; c < 2; c++) begin
      longint acc = 0;
      longint w[2][2];
      longint h;
      w[0][0] = (4096 - fu) * (4096 - fv);
      w[0][1] = fu * (4096 - fv);
      w[1][0] = (4096 - fu) * fv;
      w[1][1] = fu * fv;
      for (int r = 0; r < 2; r++) begin
        for (int k = 0; k < 2; k++) begin
          logic [31:0] word = haar_word(stream, scale, col + k, row + r);
          h = longint'($signed(word[c*16+:16]));
          acc += w[r][k] * h;
        end
      end
      acc = (acc + (longint'(1) <<< (shift - 1))) >>> shift;
      result[c*HAARI_W+:HAARI_W] = HAARI_W'(acc);
    end
    return result;
  endfunction

  // Reference interpolation of the orientation lane, modulo 2**44
  function automatic logic [43:0] sii_interp(int stream, int scale, int u, int v);
    int col = u >>> 12;
    int row = v >>> 12;
    longint fu = longint'(u & 4095);
    longint fv = longint'(v & 4095);
    longint acc;
    acc = (4096 - fu) * (4096 - fv) * sii(stream, scale, col, row) + fu * (4096 - fv) *
        sii(stream, scale, col + 1, row) + (4096 - fu) * fv * sii(stream, scale, col, row + 1) +
        fu * fv * sii(stream, scale, col + 1, row + 1);
    return 44'(acc);
  endfunction

  // Floating-point SURF orientation at the exact point position, for accuracy figures
  function automatic real float_sii(int stream, int scale, real u, real v);
    int  col = int'($floor(u));
    int  row = int'($floor(v));
    real fu = u - real'(col);
    real fv = v - real'(row);
    return (1.0 - fu) * (1.0 - fv) * real'(sii(
        stream, scale, col, row
    )) + fu * (1.0 - fv) * real'(sii(
        stream, scale, col + 1, row
    )) + (1.0 - fu) * fv * real'(sii(
        stream, scale, col, row + 1
    )) + fu * fv * real'(sii(
        stream, scale, col + 1, row + 1
    ));
  endfunction

  function automatic real float_orientation(int stream, bs_point_t point, bit quantized);
    real pi = 3.14159265358979;
    real s0 = real'(point.scale + 2);
    real u = (real'(point.x) / 16.0 + 0.5) / s0 - 1.0;
    real v = (real'(point.y) / 16.0 + 0.5) / s0 - 1.0;
    real lattice[15][15];
    real bin_x[36];
    real bin_y[36];
    real best_m = -1.0;
    real best_x = 0.0;
    real best_y = 0.0;
    real angle;
    if (quantized) begin
      u = real'(grid_position(int'(point.x), int'(point.scale))) / 4096.0;
      v = real'(grid_position(int'(point.y), int'(point.scale))) / 4096.0;
    end
    for (int b = 0; b < 15; b++) begin
      for (int a = 0; a < 15; a++) begin
        lattice[b][a] = float_sii(stream, point.scale, u + real'(a - 7), v + real'(b - 7));
      end
    end
    for (int k = 0; k < 36; k++) begin
      bin_x[k] = 0.0;
      bin_y[k] = 0.0;
    end
    for (int j = -5; j <= 5; j++) begin
      for (int i = -5; i <= 5; i++) begin
        real hx;
        real hy;
        real g;
        int  k;
        if (i * i + j * j >= 36) continue;
        hx = (lattice[j+9][i+9] - 2.0 * lattice[j+9][i+7] + lattice[j+9][i+5])
           - (lattice[j+5][i+9] - 2.0 * lattice[j+5][i+7] + lattice[j+5][i+5]);
        hy = (lattice[j+9][i+9] - lattice[j+9][i+5]) - 2.0 * (lattice[j+7][i+9] - lattice[j+7][i+5])
           + (lattice[j+5][i+9] - lattice[j+5][i+5]);
        g = $exp(-real'(i * i + j * j) / 12.5);
        angle = $atan2(hy, hx);
        if (angle < 0.0) angle += 2.0 * pi;
        k = int'($floor(angle / (pi / 18.0)));
        if (k > 35) k = 35;
        bin_x[k] += g * hx;
        bin_y[k] += g * hy;
      end
    end
    for (int p = 0; p < 36; p++) begin
      real sx = 0.0;
      real sy = 0.0;
      for (int q = 0; q < 6; q++) begin
        sx += bin_x[(p+q)%36];
        sy += bin_y[(p+q)%36];
      end
      if (sx * sx + sy * sy > best_m) begin
        best_m = sx * sx + sy * sy;
        best_x = sx;
        best_y = sy;
      end
    end
    angle = $atan2(best_y, best_x);
    if (angle < 0.0) angle += 2.0 * pi;
    return angle * 65536.0 / (2.0 * pi);
  endfunction

  typedef struct {
    int angle;
    int cos_a;
    int sin_a;
    real float_angle;
    longint best_x;
    longint best_y;
  } ori_result_t;

  // Orientation reference, written from the unit's specification
  class ori_model;
    longint gauss[36];
    longint atan_step[16];
    longint companion;

    function new();
      real gain = 1.0;
      for (int r2 = 0; r2 < 36; r2++) begin
        gauss[r2] = longint'($floor(32768.0 * $exp(-real'(r2) / 12.5) + 0.5));
      end
      for (int i = 0; i < 16; i++) begin
        atan_step[i] =
            longint'($floor(1048576.0 * $atan(2.0 ** (-i)) / (2.0 * 3.14159265358979) + 0.5));
        gain = gain * $sqrt(1.0 + 2.0 ** (-2 * i));
      end
      companion = longint'($floor(262144.0 / gain + 0.5));
    endfunction

    // Vectoring CORDIC with the companion vector
    function automatic void cordic(longint x_in, longint y_in, output longint z, output longint cx,
                                   output longint cy);
      longint x = x_in;
      longint y = y_in;
      longint nx;
      longint ny;
      longint ncx;
      longint ncy;
      z  = 0;
      cx = companion;
      cy = 0;
      if (x < 0) begin
        x  = -x;
        y  = -y;
        z  = 524288;
        cx = -companion;
      end
      for (int i = 0; i < 16; i++) begin
        if (y >= 0) begin
          nx  = x + (y >>> i);
          ny  = y - (x >>> i);
          z   = z + atan_step[i];
          ncx = cx - (cy >>> i);
          ncy = cy + (cx >>> i);
        end else begin
          nx  = x - (y >>> i);
          ny  = y + (x >>> i);
          z   = z - atan_step[i];
          ncx = cx + (cy >>> i);
          ncy = cy - (cx >>> i);
        end
        x  = nx;
        y  = ny;
        cx = ncx;
        cy = ncy;
      end
      z = z & 64'hFFFFF;
    endfunction

    function automatic longint wrap41(longint value);
      longint low = value & 64'h1FF_FFFF_FFFF;
      return (low >= 64'h100_0000_0000) ? low - 64'h200_0000_0000 : low;
    endfunction

    function automatic ori_result_t run(int stream, bs_point_t point);
      ori_result_t result;
      int u = grid_position(int'(point.x), int'(point.scale));
      int v = grid_position(int'(point.y), int'(point.scale));
      longint lattice[15][15];
      longint bin_x[36];
      longint bin_y[36];
      longint best_m;
      longint best_x;
      longint best_y;
      real fx;
      real fy;
      for (int b = -7; b <= 7; b++) begin
        for (int a = -7; a <= 7; a++) begin
          lattice[b+7][a+7] = longint
              '(sii_interp(stream, point.scale, u + 4096 * a, v + 4096 * b)) & 64'h1FF_FFFF_FFFF;
        end
      end
      for (int k = 0; k < 36; k++) begin
        bin_x[k] = 0;
        bin_y[k] = 0;
      end
      fx = 0.0;
      fy = 0.0;
      for (int j = -5; j <= 5; j++) begin
        for (int i = -5; i <= 5; i++) begin
          longint hx;
          longint hy;
          longint dx;
          longint dy;
          longint z;
          longint cx;
          longint cy;
          int k;
          int r2 = i * i + j * j;
          if (r2 >= 36) continue;
          hx = wrap41((lattice[j+9][i+9] - 2 * lattice[j+9][i+7] + lattice[j+9][i+5])
                    - (lattice[j+5][i+9] - 2 * lattice[j+5][i+7] + lattice[j+5][i+5])) >>> 8;
          hy = wrap41((lattice[j+9][i+9] - lattice[j+9][i+5])
                    - 2 * (lattice[j+7][i+9] - lattice[j+7][i+5])
                    + (lattice[j+5][i+9] - lattice[j+5][i+5])) >>> 8;
          dx = (hx * gauss[r2] + (64'sd1 <<< 26)) >>> 27;
          dy = (hy * gauss[r2] + (64'sd1 <<< 26)) >>> 27;
          cordic(hx >>> 8, hy >>> 8, z, cx, cy);
          k = int'((36 * z) >>> 20);
          bin_x[k] += dx;
          bin_y[k] += dy;
        end
      end
      best_m = -1;
      best_x = 0;
      best_y = 0;
      for (int p = 0; p < 36; p++) begin
        longint sx = 0;
        longint sy = 0;
        longint m;
        for (int q = 0; q < 6; q++) begin
          sx += bin_x[(p+q)%36];
          sy += bin_y[(p+q)%36];
        end
        m = sx * sx + sy * sy;
        if (m > best_m) begin
          best_m = m;
          best_x = sx;
          best_y = sy;
        end
      end
      result.best_x = best_x;
      result.best_y = best_y;
      if (best_x == 0 && best_y == 0) begin
        result.angle = 0;
        result.cos_a = 16384;
        result.sin_a = 0;
        result.float_angle = 0.0;
      end else begin
        longint z;
        longint cx;
        longint cy;
        cordic(best_x, best_y, z, cx, cy);
        result.angle = int'(((z + 8) >>> 4) & 65535);
        result.cos_a = int'((cx + 8) >>> 4);
        result.sin_a = int'((cy + 8) >>> 4);
        result.float_angle = $atan2(real'(best_y), real'(best_x));
      end
      return result;
    endfunction
  endclass

endpackage
