// Stream configuration as firmware would program it

class bs_tb_stream_cfg;
  rand bit enable;
  rand bit upright;
  rand int unsigned width;
  rand int unsigned height;
  rand int unsigned line_period;
  rand int unsigned weight;
  rand int unsigned min_pts;
  rand int unsigned max_pts;
  rand int unsigned grid_x;
  rand int unsigned grid_y;
  rand logic [31:0] th_init;
  rand logic [31:0] th_min;
  rand logic [31:0] th_max;
  rand int unsigned th_gain;
  rand int unsigned ring_size;
  rand int unsigned ring_thresh;
  logic [39:0] ring_base;
  logic [39:0] win_base;
  logic [39:0] win_limit;
  // Previous-frame matching and the match ring
  bit match_en;
  bit match_sign;
  int unsigned match_shift;
  int unsigned match_radius;
  int unsigned match_visit;
  int unsigned match_ratio;
  logic [39:0] match_base;
  int unsigned match_size;

  // Frame sizes of the CI runs, and line periods with room for the other streams
  int unsigned max_width = 320;
  int unsigned max_height = 64;
  int unsigned period_factor = 4;

  constraint c_size {
    width inside {[64 : max_width]};
    height inside {[32 : max_height]};
  }
  constraint c_period {
    line_period >= width * period_factor + 64;
    line_period <= width * period_factor + 256;
  }
  constraint c_points {
    weight inside {[1 : 255]};
    min_pts inside {[1 : 400]};
    max_pts inside {[min_pts : 2000]};
    grid_x inside {[1 : 16]};
    grid_y inside {[1 : 16]};
  }
  // Starting thresholds well below the usual responses of the generated frames
  constraint c_threshold {
    th_min inside {[32'h0000_4000 : 32'h0004_0000]};
    th_init inside {[32'h0001_0000 : 32'h0008_0000]};
    th_min <= th_init;
    th_init <= th_max;
    th_max < 32'h0100_0000;
    th_gain inside {[0 : 12]};
  }
  constraint c_ring {
    ring_size inside {[2 : 64]};
    ring_thresh inside {[1 : ring_size]};
  }

  // Height and line period of a re-arm that keeps every other setting, so that the two
  // banks of the stream differ only there. The line period reaches about twice that of a
  // full draw.
  function void draw_geometry();
    height = $urandom_range(max_height, 32);
    line_period = $urandom_range(2 * width * period_factor + 256, width * period_factor + 64);
  endfunction

  function new(int stream = 0);
    enable = 1'b1;
    upright = 1'b0;
    width = 64;
    height = 48;
    line_period = 512;
    weight = 1;
    min_pts = 50;
    max_pts = 1000;
    grid_x = 1;
    grid_y = 1;
    th_init = 32'h0;
    th_min = 32'h0;
    th_max = 32'hFFFF_FFFF;
    th_gain = 31;
    ring_size = 256;
    ring_thresh = 16;
    match_en = 1'b0;
    match_sign = 1'b1;
    match_shift = 5;
    match_radius = 16;
    match_visit = 128;
    match_ratio = 164;
    match_base = '0;
    match_size = 64;
    place(stream);
  endfunction

  // Ring and window of the stream, 16 MB apart so that streams never share a page
  function void place(int stream, int generation = 0);
    ring_base = 40'h80_0000_0000 + 40'(stream) * 40'h100_0000 + 40'(generation) * 40'h10_0000;
    win_base  = ring_base;
    win_limit = ring_base + 40'(ring_size) * REC_BYTES;
  endfunction

  function void fit_window();
    win_base  = ring_base;
    win_limit = ring_base + 40'(ring_size) * REC_BYTES;
  endfunction

  function bs_tb_stream_cfg copy();
    bs_tb_stream_cfg other = new();
    other.enable = enable;
    other.upright = upright;
    other.width = width;
    other.height = height;
    other.line_period = line_period;
    other.weight = weight;
    other.min_pts = min_pts;
    other.max_pts = max_pts;
    other.grid_x = grid_x;
    other.grid_y = grid_y;
    other.th_init = th_init;
    other.th_min = th_min;
    other.th_max = th_max;
    other.th_gain = th_gain;
    other.ring_size = ring_size;
    other.ring_thresh = ring_thresh;
    other.ring_base = ring_base;
    other.win_base = win_base;
    other.win_limit = win_limit;
    other.match_en = match_en;
    other.match_sign = match_sign;
    other.match_shift = match_shift;
    other.match_radius = match_radius;
    other.match_visit = match_visit;
    other.match_ratio = match_ratio;
    other.match_base = match_base;
    other.match_size = match_size;
    return other;
  endfunction

  function longint unsigned slot_addr(int slot);
    return 64'(ring_base) + 64'(slot) * REC_BYTES;
  endfunction

  function bit in_ring(longint unsigned addr);
    return addr >= 64'(ring_base) && addr < 64'(ring_base) + 64'(ring_size) * REC_BYTES;
  endfunction

  function string sprint();
    return $sformatf(
        "en %0d up %0d %0dx%0d period %0d weight %0d pts %0d..%0d grid %0dx%0d th %0h [%0h,%0h] gain %0d ring %h x %0d thresh %0d win %h..%h",
        enable,
        upright,
        width,
        height,
        line_period,
        weight,
        min_pts,
        max_pts,
        grid_x,
        grid_y,
        th_init,
        th_min,
        th_max,
        th_gain,
        ring_base,
        ring_size,
        ring_thresh,
        win_base,
        win_limit
    );
  endfunction
endclass
