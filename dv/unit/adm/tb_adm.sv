// Unit testbench of bs_adm's admission decision. Expected outcomes come from a reference
// of the grid, cell cap and frame cap written from the admission specification, and
// every admitted point must come out of its scale's queue in order.
module tb_adm;
  import bs_pkg::*;

  localparam int QUEUE_DEPTH = 64;
  localparam int QUIET_CYCLES = 48;

  typedef enum int {
    OUT_ADMIT,
    OUT_CELL,
    OUT_FRAME
  } outcome_e;

  typedef struct {
    outcome_e outcome;
    int       x;
    int       y;
    int       scale;
  } expect_t;

  // Clock and reset
  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n;

  string test_name;
  int unsigned seed;
  int errors = 0;
  int checked = 0;
  int admitted_seen = 0;
  int rejected_seen = 0;

  bs_cfg_t [1:0] cfg;
  bs_adm_evt_t evt;
  logic [RESP_W-1:0] threshold;

  bs_cand_if cand ();
  bs_th_if th ();
  bs_wm_if wm ();
  bs_q_if q ();

  bs_adm #(
      .STREAM_ID  (0),
      .MAX_WIDTH  (320),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .cand     (cand),
      .th       (th),
      .wm       (wm),
      .q        (q),
      .evt      (evt),
      .threshold(threshold)
  );

  // Store watermarks are not used by the decision
  assign wm.sii_any = '0;
  assign wm.sii_newest = '0;
  assign wm.sii_oldest = '0;
  assign wm.haar_any = '0;
  assign wm.haar_newest = '0;
  assign wm.haar_oldest = '0;
  assign wm.haar_age = '0;
  assign wm.fbase_valid = '1;
  assign wm.fbase = '0;
  assign wm.closed = '0;
  assign wm.last_seq = '0;

  // Every head is taken at once
  assign q.pop = q.head_valid;

  // Reference state
  expect_t expected[$];
  expect_t heads_expected[NUM_SCALES][$];
  int ref_count[256];
  int ref_frame_count;
  bit ref_open;
  int ref_bank;
  int cur_epoch;
  int cur_frame;
  int cur_frame_num;

  function automatic int grid_limit(input int value);
    if (value == 0) return 1;
    if (value > 16) return 16;
    return value;
  endfunction

  // Cell column or row: the number of bounds floor(i * size / cells) at or below pos
  function automatic int ref_axis(input int pos, input int size, input int cells);
    int index = 0;
    for (int i = 1; i < cells; i++) begin
      if ((i * size) / cells <= pos) index++;
    end
    return index;
  endfunction

  function automatic int ref_cap(input bs_cfg_t bank);
    int cell_total = grid_limit(int'(bank.grid_x)) * grid_limit(int'(bank.grid_y));
    return (int'(bank.max_pts) + cell_total - 1) / cell_total;
  endfunction

  function automatic outcome_e ref_decide(input int x, input int y);
    bs_cfg_t bank = cfg[ref_bank];
    int cx = ref_axis(x, int'(bank.width), grid_limit(int'(bank.grid_x)));
    int cy = ref_axis(y, int'(bank.height), grid_limit(int'(bank.grid_y)));
    int index = cy * 16 + cx;
    if (ref_count[index] >= ref_cap(bank)) return OUT_CELL;
    if (ref_frame_count >= int'(bank.max_pts)) return OUT_FRAME;
    ref_count[index]++;
    ref_frame_count++;
    return OUT_ADMIT;
  endfunction

  // Driver
  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic send_cand(input int x, input int y, input int scale);
    bs_cand_t value;
    expect_t  item;
    value = '0;
    value.scale = SCALE_W'(scale);
    value.frame = FTAG_W'(cur_frame);
    value.x = COORD_W'((x << COORD_FRAC_W) + $urandom_range(0, 15));
    value.y = COORD_W'((y << COORD_FRAC_W) + $urandom_range(0, 15));
    value.sigma = SIGMA_W'(16'h0200);
    value.response = RESP_W'($urandom_range(1000, 100000));
    cand.valid = 1'b1;
    cand.cand = value;
    @(negedge clk);
    cand.valid = 1'b0;
    if (ref_open) begin
      item.outcome = ref_decide(x, y);
      item.x = int'(value.x);
      item.y = int'(value.y);
      item.scale = scale;
      expected.push_back(item);
      if (item.outcome == OUT_ADMIT) heads_expected[scale].push_back(item);
    end
  endtask

  task automatic send_tok(input bit eof);
    bs_tok_t value;
    value = '0;
    value.eof = eof;
    value.epoch = EPOCH_W'(cur_epoch);
    value.frame = FTAG_W'(cur_frame);
    value.frame_num = FRAME_NUM_W'(cur_frame_num);
    value.rows = POS_W'(cfg[cur_epoch%2].height);
    cand.tok_valid = 1'b1;
    cand.tok = value;
    @(negedge clk);
    cand.tok_valid = 1'b0;
  endtask

  // Epoch-only start token of a disabled frame that took an arm
  task automatic send_epoch_only();
    bs_tok_t value;
    cur_epoch = (cur_epoch + 1) % 4;
    value = '0;
    value.epoch_only = 1'b1;
    value.epoch = EPOCH_W'(cur_epoch);
    value.frame = FTAG_W'(cur_frame);
    value.frame_num = FRAME_NUM_W'(cur_frame_num);
    cand.tok_valid = 1'b1;
    cand.tok = value;
    @(negedge clk);
    cand.tok_valid = 1'b0;
  endtask

  // Start of frame, optionally after the previous frame's end
  task automatic start_frame(input bit with_eof, input bit new_epoch);
    if (with_eof) send_tok(1'b1);
    if (new_epoch) cur_epoch = (cur_epoch + 1) % 4;
    cur_frame = (cur_frame + 1) % 4;
    cur_frame_num++;
    send_tok(1'b0);
    ref_open = 1'b1;
    ref_bank = cur_epoch % 2;
    ref_frame_count = 0;
    foreach (ref_count[i]) ref_count[i] = 0;
  endtask

  // Monitor: one outcome per candidate, in order
  always @(posedge clk) begin
    if (rst_n && evt.candidate) begin
      expect_t  item;
      outcome_e seen;
      seen = evt.admitted ? OUT_ADMIT : (evt.rej_cell ? OUT_CELL : OUT_FRAME);
      if (evt.rej_queue) begin
        $display("ERROR: queue full rejection, which no test here should cause");
        errors++;
      end
      if (expected.size() == 0) begin
        $display("ERROR: outcome %s with no candidate outstanding", seen.name());
        errors++;
      end else begin
        item = expected.pop_front();
        checked++;
        if (seen != item.outcome) begin
          $display("ERROR: candidate %0d at (%0d, %0d) scale %0d: expected %s, seen %s", checked,
                   item.x >> 4, item.y >> 4, item.scale, item.outcome.name(), seen.name());
          errors++;
        end
        if (seen == OUT_ADMIT) admitted_seen++;
        else rejected_seen++;
      end
    end
  end

  // Queue order
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        if (q.pop[s]) begin
          if (heads_expected[s].size() == 0) begin
            $display("ERROR: scale %0d head with no admitted point outstanding", s);
            errors++;
          end else begin
            expect_t item;
            item = heads_expected[s].pop_front();
            if (int'(q.head[s].x) != item.x || int'(q.head[s].y) != item.y) begin
              $display("ERROR: scale %0d head (%0h, %0h), expected (%0h, %0h)", s, q.head[s].x,
                       q.head[s].y, item.x, item.y);
              errors++;
            end
          end
        end
      end
    end
  end

  // Fullest holding queue seen
  int hold_max = 0;
  always @(posedge clk) begin
    if (rst_n && int'(dut.hold_count) > hold_max) hold_max = int'(dut.hold_count);
  end

  function automatic bs_cfg_t make_bank(input int width, input int height, input int grid_x,
                                        input int grid_y, input int max_pts);
    bs_cfg_t bank = '0;
    bank.enable = 1'b1;
    bank.width = POS_W'(width);
    bank.height = POS_W'(height);
    bank.line_period = LINE_PERIOD_W'(width + 64);
    bank.weight = 8'd1;
    bank.min_pts = PTS_W'(max_pts / 2);
    bank.max_pts = PTS_W'(max_pts);
    bank.grid_x = GRID_W'(grid_x);
    bank.grid_y = GRID_W'(grid_y);
    bank.th_init = 32'd100;
    bank.th_max = 32'd100000;
    bank.th_gain = 5'd2;
    return bank;
  endfunction

  // Pixel position inside cell (cx, cy) of a bank, away from the bounds
  function automatic void cell_point(input bs_cfg_t bank, input int cx, input int cy, output int x,
                                     output int y);
    int gx = grid_limit(int'(bank.grid_x));
    int gy = grid_limit(int'(bank.grid_y));
    x = (cx * int'(bank.width)) / gx + 1;
    y = (cy * int'(bank.height)) / gy + 1;
  endfunction

  // Runs of candidates in one or two cells at a fixed spacing, each in a new frame
  task automatic test_cells();
    int ax, ay, bx, by;
    cfg[0] = make_bank(320, 240, 4, 4, 48);
    cfg[1] = cfg[0];
    start_frame(1'b0, 1'b0);
    idle(QUIET_CYCLES);
    cell_point(cfg[0], 1, 2, ax, ay);
    cell_point(cfg[0], 2, 2, bx, by);
    for (int gap = 0; gap <= 5; gap++) begin
      for (int n = 0; n < 6; n++) begin
        send_cand(ax, ay, n % 4);
        idle(gap);
      end
      start_frame(1'b1, 1'b0);
      idle(gap);
      for (int n = 0; n < 8; n++) begin
        if (n % 2 == 0) send_cand(ax, ay, n % 4);
        else send_cand(bx, by, n % 4);
        idle(gap);
      end
      start_frame(1'b0, 1'b0);
      idle(gap);
      for (int n = 0; n < 9; n++) begin
        if (n % 3 == 1) send_cand(bx, by + 3, 0);
        else send_cand(ax + 2, ay, 1);
        idle(gap);
      end
      start_frame(1'b1, 1'b0);
      idle(gap);
    end
  endtask

  // A start of frame between candidates of one cell, at every spacing up to the pipeline depth
  task automatic test_sof();
    int ax, ay, bx, by;
    cfg[0] = make_bank(320, 240, 4, 4, 48);
    cfg[1] = cfg[0];
    start_frame(1'b0, 1'b0);
    idle(QUIET_CYCLES);
    cell_point(cfg[0], 3, 1, ax, ay);
    cell_point(cfg[0], 0, 3, bx, by);
    for (int ahead = 1; ahead <= 4; ahead++) begin
      for (int lead = 0; lead <= 5; lead++) begin
        for (int trail = 0; trail <= 5; trail++) begin
          for (int with_eof = 0; with_eof < 2; with_eof++) begin
            for (int n = 0; n < ahead; n++) send_cand(ax, ay, n % 4);
            idle(lead);
            start_frame(with_eof[0], 1'b0);
            idle(trail);
            send_cand(ax, ay, 0);
            send_cand(bx, by, 1);
            send_cand(ax, ay, 2);
            send_cand(ax, ay, 3);
            send_cand(ax, ay, 0);
            idle(trail);
          end
        end
      end
    end
  endtask

  // Random spacing, cells, frame ends and epoch changes with varied grids and caps
  task automatic test_random();
    int points_x[4], points_y[4];
    for (int bank = 0; bank < 2; bank++) begin
      cfg[bank] = make_bank(
          $urandom_range(
              64, 320
          ),
          $urandom_range(
              64, 240
          ),
          $urandom_range(
              0, 6
          ),
          $urandom_range(
              0, 6
          ),
          $urandom_range(
              2, 60)
      );
    end
    start_frame(1'b0, 1'b0);
    idle(QUIET_CYCLES);
    for (int frame = 0; frame < 400; frame++) begin
      bs_cfg_t bank = cfg[ref_bank];
      int gx = grid_limit(int'(bank.grid_x));
      int gy = grid_limit(int'(bank.grid_y));
      int count = $urandom_range(4, 40);
      for (int p = 0; p < 4; p++) begin
        cell_point(bank, $urandom_range(0, gx - 1), $urandom_range(0, gy - 1), points_x[p],
                   points_y[p]);
        points_x[p] += $urandom_range(0, 2);
      end
      if ($urandom_range(0, 3) == 0) begin
        points_x[3] = $urandom_range(0, int'(bank.width) - 1);
        points_y[3] = $urandom_range(0, int'(bank.height) - 1);
      end
      for (int n = 0; n < count; n++) begin
        int p = $urandom_range(0, 3);
        send_cand(points_x[p], points_y[p], $urandom_range(0, 3));
        idle($urandom_range(0, 3) == 0 ? $urandom_range(0, 6) : 0);
      end
      idle($urandom_range(0, 4));
      if ($urandom_range(0, 9) == 0) begin
        // New epoch: the bank it uses is rewritten first, then candidates wait for the grid
        int next = (cur_epoch + 1) % 2;
        cfg[next] = make_bank(
            $urandom_range(
                64, 320
            ),
            $urandom_range(
                64, 240
            ),
            $urandom_range(
                0, 17
            ),
            $urandom_range(
                0, 17
            ),
            $urandom_range(
                0, 80)
        );
        start_frame($urandom_range(0, 1) == 1, 1'b1);
        idle(QUIET_CYCLES);
      end else begin
        start_frame($urandom_range(0, 1) == 1, 1'b0);
        idle($urandom_range(0, 4));
      end
    end
  endtask

  // Bursts of candidates from the first cycles after a start of frame that begins a new
  // epoch, while the new bank's grid is derived. The bank changes every time, with every
  // grid size from 0 to 17 on both axes, and the points lie in one cell, in two cells, on
  // cell bounds or anywhere in the frame.
  task automatic test_epoch();
    cfg[0] = make_bank(320, 240, 4, 4, 48);
    cfg[1] = cfg[0];
    for (int round = 0; round < 120; round++) begin
      int variant = round % 5;
      int lead = round % (bs_adm_pkg::ADM_DERIVE_CYCLES + 3);
      int pattern = (round / 5) % 4;
      int count = (variant == 2) ? 3 : $urandom_range(12, 30);
      int width, height, max_pts, gx, gy, ax, ay, bx, by;
      bs_cfg_t bank;

      // End of the previous frame, then the gap that bs_nms keeps after an end token
      if (round > 0) begin
        send_tok(1'b1);
        idle(12);
        if (variant == 3) begin
          idle(QUIET_CYCLES);
          send_epoch_only();
        end
      end

      width = $urandom_range(64, 320);
      height = $urandom_range(64, 240);
      max_pts = $urandom_range(1, 60);
      bank = make_bank(width, height, round % 18, (round * 5 + 7) % 18, max_pts);
      cfg[(cur_epoch+1)%2] = bank;
      gx = grid_limit(int'(bank.grid_x));
      gy = grid_limit(int'(bank.grid_y));
      cell_point(bank, $urandom_range(0, gx - 1), $urandom_range(0, gy - 1), ax, ay);
      cell_point(bank, $urandom_range(0, gx - 1), $urandom_range(0, gy - 1), bx, by);
      start_frame(1'b0, 1'b1);
      idle(lead);

      for (int n = 0; n < count; n++) begin
        int x, y;
        case (pattern)
          0: begin
            x = ax;
            y = ay;
          end
          1: begin
            x = (n % 2 == 0) ? ax : bx;
            y = (n % 2 == 0) ? ay : by;
          end
          2: begin
            x = ($urandom_range(1, gx) * width) / gx - $urandom_range(0, 1);
            y = ($urandom_range(1, gy) * height) / gy - $urandom_range(0, 1);
          end
          default: begin
            x = $urandom_range(0, width - 1);
            y = $urandom_range(0, height - 1);
          end
        endcase
        send_cand(x, y, $urandom_range(0, 3));

        // A frame of the same epoch starts while the first is still held
        if (variant == 1 && n == 4) start_frame(1'b1, 1'b0);
      end
    end
    send_tok(1'b1);

    if (hold_max != bs_adm_pkg::ADM_HOLD_DEPTH) begin
      $display("ERROR: holding queue reached %0d entries, expected %0d", hold_max,
               bs_adm_pkg::ADM_HOLD_DEPTH);
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "cells";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cand.valid = 1'b0;
    cand.tok_valid = 1'b0;
    cand.cand = '0;
    cand.tok = '0;
    cfg = '0;
    cur_epoch = 0;
    cur_frame = 3;
    cur_frame_num = 0;
    ref_open = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_name)
      "cells": test_cells();
      "sof": test_sof();
      "random": test_random();
      "epoch": test_epoch();
      default: begin
        $display("ERROR: unknown test %s", test_name);
        errors++;
      end
    endcase

    idle(200);
    if (expected.size() != 0) begin
      $display("ERROR: %0d candidates without an outcome", expected.size());
      errors++;
    end
    for (int s = 0; s < NUM_SCALES; s++) begin
      if (heads_expected[s].size() != 0) begin
        $display("ERROR: scale %0d has %0d admitted points not seen at the head", s,
                 heads_expected[s].size());
        errors++;
      end
    end
    $display("%0d candidates checked, %0d admitted, %0d rejected", checked, admitted_seen,
             rejected_seen);
    if (errors == 0 && checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
