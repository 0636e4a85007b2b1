// Formal harness of one store ring with its read port, at a few slots and columns
module fv_msr_ring
  import bs_pkg::*;
  import bs_msr_pkg::*;
#(
    parameter bit HAAR = 1'b0,
    parameter int ROWS = 6,
    parameter int COLS = 4,
    localparam int DATA_W = 4,
    localparam int TOP_INIT = HAAR ? MSR_SEQ_FIRST - 2 : MSR_SEQ_FIRST - 1,
    localparam int SLOT_BITS = $clog2(ROWS),
    localparam int COL_W = $clog2(COLS + 1),
    localparam int HALF_COLS = (COLS + 1) / 2,
    localparam int DEPTH = (ROWS / 2) * HALF_COLS,
    localparam int BANK_ADDR_W = $clog2(DEPTH),
    localparam int NUM_FRAMES = 1 << FTAG_W
) (
    input logic clk,

    // Row events of the write side
    input logic                 adv,
    input logic                 done,
    input logic                 done_live,
    input logic [   FTAG_W-1:0] done_frame,
    input logic [MSR_IDX_W-1:0] done_row,

    // Writes
    input logic [1:0]                wr_valid,
    input logic [1:0][SLOT_BITS-1:0] wr_slot,
    input logic [1:0][    COL_W-1:0] wr_col,
    input logic [1:0][   DATA_W-1:0] wr_data,

    // Frame table
    input logic [NUM_FRAMES-1:0]                frame_valid,
    input logic [NUM_FRAMES-1:0][ ROWSEQ_W-1:0] frame_base,
    input logic [NUM_FRAMES-1:0]                frame_closed,
    input logic [NUM_FRAMES-1:0][MSR_IDX_W-1:0] frame_cols,
    input logic [NUM_FRAMES-1:0]                frame_whole,
    input logic [NUM_FRAMES-1:0][MSR_IDX_W-1:0] frame_last,

    // Read requests
    input logic                        req_valid,
    input logic        [   FTAG_W-1:0] req_frame,
    input logic signed [MSR_IDX_W-1:0] req_row,
    input logic signed [MSR_IDX_W-1:0] req_col
);

  localparam int SUM_W = MSR_IDX_W + 1;

  // Reset in the first cycle only
  logic init = 1'b1;
  logic rst_n;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  logic [SLOT_BITS-1:0] top_slot;
  logic [ ROWSEQ_W-1:0] top_seq;
  logic [ ROWSEQ_W-1:0] newest_seq;
  logic [ ROWSEQ_W-1:0] oldest_seq;
  logic                 any;

  bs_srd_if #(.DATA_W(DATA_W)) rd ();

  assign rd.req_valid = req_valid;
  assign rd.req_frame = req_frame;
  assign rd.req_row   = req_row;
  assign rd.req_col   = req_col;

  bs_msr_ring #(
      .ROWS    (ROWS),
      .COLS    (COLS),
      .DATA_W  (DATA_W),
      .HAAR    (HAAR),
      .TOP_INIT(TOP_INIT)
  ) u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .adv         (adv),
      .done        (done),
      .done_live   (done_live),
      .done_frame  (done_frame),
      .done_row    (done_row),
      .top_slot    (top_slot),
      .top_seq     (top_seq),
      .newest_seq  (newest_seq),
      .oldest_seq  (oldest_seq),
      .any         (any),
      .wr_valid    (wr_valid),
      .wr_slot     (wr_slot),
      .wr_col      (wr_col),
      .wr_data     (wr_data),
      .frame_valid (frame_valid),
      .frame_base  (frame_base),
      .frame_closed(frame_closed),
      .frame_cols  (frame_cols),
      .frame_whole (frame_whole),
      .frame_last  (frame_last),
      .rd          (rd)
  );

  // Guarantees of the write side, which the ring checker asserts in simulation. A row
  // completes only after its start, and a live row at least two cycles after it. The
  // write side stays at most ROWS - 1 rows ahead of the completions (it keeps 3). A frame
  // has at most the ring's columns, less the Haar ring's margin column. The bank data is
  // not looked at, so the writes are free.
  logic adv_q;
  always_ff @(posedge clk) adv_q <= init ? 1'b0 : adv;

  always_comb begin
    for (int f = 0; f < NUM_FRAMES; f++) begin
      assume ($signed(frame_cols[f]) > 0 && $signed(frame_cols[f]) <= (HAAR ? COLS - 1 : COLS));
    end
    if (init) begin
      assume (!adv && !done && !req_valid && wr_valid == '0);
    end else begin
      if (done) begin
        assume ((top_seq != newest_seq) || adv);
      end
      if (done_live) begin
        assume (done && (top_seq != newest_seq));
        assume (!(adv_q && (top_seq == newest_seq + 1'b1)));
      end
      if (adv && !done) begin
        assume ((top_seq - newest_seq) < ROWSEQ_W'(ROWS - 1));
      end
    end
  end

  // Shadow ring: per slot the age of its row (rows started since, so below ROWS), whether
  // the row is live, its frame tag, and the cycles since its start (up to 2)
  localparam int AGE_W = SLOT_BITS + 1;

  logic [SLOT_BITS-1:0]            sh_top_slot;
  logic [SLOT_BITS-1:0]            sh_newest_slot;
  logic [     AGE_W-1:0]           sh_behind;
  logic [     ROWS-1:0][AGE_W-1:0] sh_age;
  logic [     ROWS-1:0]            sh_live;
  logic [     ROWS-1:0][FTAG_W-1:0] sh_frame;
  logic [     ROWS-1:0][      1:0] sh_since;

  function automatic logic [SLOT_BITS-1:0] next_slot(input logic [SLOT_BITS-1:0] slot);
    return (int'(slot) == ROWS - 1) ? '0 : slot + 1'b1;
  endfunction

  // Slot n behind a slot, for n below ROWS
  function automatic logic [SLOT_BITS-1:0] back(input logic [SLOT_BITS-1:0] slot,
                                                input logic [AGE_W-1:0] n);
    logic [AGE_W-1:0] wide;
    wide = {1'b0, slot};
    return SLOT_BITS'((wide >= n) ? wide - n : wide + AGE_W'(ROWS) - n);
  endfunction

  always_ff @(posedge clk) begin
    if (init) begin
      sh_top_slot <= '0;
      sh_newest_slot <= '0;
      sh_behind <= '0;
      sh_live <= '0;
      sh_since <= '{default: 2'd2};
      for (int s = 0; s < ROWS; s++) begin
        sh_age[s] <= AGE_W'((ROWS - s) % ROWS);
      end
    end else begin
      for (int s = 0; s < ROWS; s++) begin
        if (sh_since[s] != 2'd2) begin
          sh_since[s] <= sh_since[s] + 1'b1;
        end
        if (adv) begin
          sh_age[s] <= sh_age[s] + 1'b1;
        end
      end
      sh_behind <= sh_behind + AGE_W'(adv) - AGE_W'(done);
      if (adv) begin
        sh_top_slot <= next_slot(sh_top_slot);
        sh_age[next_slot(sh_top_slot)] <= '0;
        sh_live[next_slot(sh_top_slot)] <= 1'b0;
        sh_since[next_slot(sh_top_slot)] <= '0;
      end
      if (done) begin
        sh_newest_slot <= next_slot(sh_newest_slot);
      end
      if (done && done_live) begin
        sh_live[next_slot(sh_newest_slot)]  <= 1'b1;
        sh_frame[next_slot(sh_newest_slot)] <= done_frame;
      end
    end
  end

  // Requested rows as ages at the request, formed as the distance from the newest started
  // row to the frame's base plus the row (the frame's last row for the clamp row of a
  // whole frame), and the slot each then has
  logic        [1:0][ROWSEQ_W-1:0]  req_age;
  logic        [1:0]                req_need;
  logic        [1:0][SLOT_BITS-1:0] req_slot;
  logic signed [   SUM_W-1:0]       row_in   [2];
  logic signed [   SUM_W-1:0]       col_in   [2];
  logic signed [   SUM_W-1:0]       last;
  logic signed [   SUM_W-1:0]       cols;
  logic        [ROWSEQ_W-1:0]       base;
  logic                             whole;

  always_comb begin
    whole = frame_closed[req_frame] && frame_whole[req_frame];
    last  = SUM_W'($signed(frame_last[req_frame]));
    cols  = SUM_W'($signed(frame_cols[req_frame]));
    base  = frame_base[req_frame];
    for (int i = 0; i < 2; i++) begin
      logic row_out;
      logic clamp;
      logic [1:0] col_const;
      row_in[i] = SUM_W'(req_row) + SUM_W'(i);
      col_in[i] = SUM_W'(req_col) + SUM_W'(i);
      if (HAAR) begin
        clamp = 1'b0;
        row_out = (row_in[i] < -1) || (whole && row_in[i] > last);
        for (int j = 0; j < 2; j++) begin
          col_const[j] = (col_in[j] < -1) || (col_in[j] >= cols);
        end
      end else begin
        clamp = whole && row_in[i] > last;
        row_out = (row_in[i] < 0) || (whole && last < 0);
        for (int j = 0; j < 2; j++) begin
          col_const[j] = col_in[j] < 0;
        end
      end
      req_age[i] = clamp ? top_seq - base - ROWSEQ_W'(last) :
          top_seq - base - ROWSEQ_W'(req_row) - ROWSEQ_W'(i);
      req_need[i] = !row_out && !(&col_const);
      req_slot[i] = back(top_slot, AGE_W'(req_age[i]));
    end
  end

  // Request history, aligned with the bank reads two cycles on and the response four,
  // with the rows started since the request
  logic [4:1]                          h_valid;
  logic [4:1][FTAG_W-1:0]              h_frame;
  logic [4:1]                          h_frame_ok;
  logic [4:1][1:0]                     h_need;
  logic [2:1][1:0][ROWSEQ_W-1:0]       h_age;
  logic [2:1][1:0][SLOT_BITS-1:0]      h_slot;
  logic [2:1][1:0]                     h_moved;
  logic [2:1][SLOT_BITS-1:0]           h_top_slot;
  logic [4:3][1:0]                     h_live;
  logic [1:0]                          stage2_live;

  always_ff @(posedge clk) begin
    h_valid <= init ? '0 : {h_valid[3:1], req_valid};
    h_frame <= {h_frame[3:1], req_frame};
    h_frame_ok <= {h_frame_ok[3:1], frame_valid[req_frame]};
    h_need <= {h_need[3:1], req_need};
    h_age <= {h_age[1], req_age};
    h_slot <= {h_slot[1], req_slot};
    h_moved <= {h_moved[1] + 2'(adv), 2'(adv)};
    h_top_slot <= {h_top_slot[1], top_slot};
    h_live <= {h_live[3], stage2_live};
  end

  // A requested row is live at the bank read if it was among the last ROWS started at the
  // request and still is, and the slot it had then holds it, completed, with the
  // requested frame tag
  logic [1:0][AGE_W-1:0] stage2_age;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      stage2_age[i]  = AGE_W'(h_age[2][i]) + AGE_W'(h_moved[2]);
      stage2_live[i] = h_age[2][i] < ROWSEQ_W'(ROWS) && stage2_age[i] < AGE_W'(ROWS) &&
          sh_live[h_slot[2][i]] && sh_age[h_slot[2][i]] == stage2_age[i] &&
          sh_frame[h_slot[2][i]] == h_frame[2];
    end
  end

  // Slot of a bank word, decoded from its address. The column count is kept a power of
  // two, so that the decode is a shift rather than a divider in the solver.
  if (HALF_COLS != (1 << $clog2(HALF_COLS))) begin : g_cols_check
    $error("fv_msr_ring: COLS must be 2 * 2^n - 1 or 2 * 2^n");
  end

  function automatic logic [BANK_ADDR_W:0] word_slot(input int bank,
                                                      input logic [BANK_ADDR_W-1:0] addr);
    return {addr >> $clog2(HALF_COLS), 1'(bank / 2)};
  endfunction

  // No sample from a retired row: every bank read is of the slot of one of the two
  // requested rows that is live as above, and a row reported ok that the border rule
  // sends to the store was live as above
  always_comb begin
    if (rst_n) begin
      for (int b = 0; b < 4; b++) begin
        if (u_ring.bank_rd_en[b]) begin
          logic [BANK_ADDR_W:0] slot;
          logic found;
          slot = word_slot(b, u_ring.bank_rd_addr[b]);
          found = 1'b0;
          assert (h_valid[2] && h_frame_ok[2]);
          for (int i = 0; i < 2; i++) begin
            if (slot == (BANK_ADDR_W + 1)'(h_slot[2][i]) && h_need[2][i] && stage2_live[i]) begin
              found = 1'b1;
            end
          end
          assert (found);
        end
      end
      assert (rd.rsp_valid == h_valid[4]);
      for (int i = 0; i < 2; i++) begin
        if (rd.rsp_valid && rd.rsp_row_ok[i]) begin
          assert (h_frame_ok[4]);
          if (h_need[4][i]) begin
            assert (h_live[4][i]);
          end
        end
      end
    end
  end

  // Invariants for the induction. The shadow pointers are the ring's, every slot holds
  // the row that its distance from the top slot gives, a live slot holds a completed row
  // started at least two cycles ago with the ring's tag.
  always_comb begin
    if (rst_n) begin
      assert (sh_top_slot == top_slot && sh_newest_slot == u_ring.newest_slot);
      assert (int'(sh_top_slot) < ROWS);
      assert ((top_seq - newest_seq) <= ROWSEQ_W'(ROWS - 1));
      assert (ROWSEQ_W'(sh_behind) == top_seq - newest_seq);
      assert (sh_newest_slot == back(sh_top_slot, sh_behind));
      for (int s = 0; s < ROWS; s++) begin
        assert (back(sh_top_slot, sh_age[s]) == SLOT_BITS'(s) && sh_age[s] < AGE_W'(ROWS));
        assert (u_ring.tag_valid[s] == sh_live[s]);
        assert (sh_since[s] <= 2'd2);
        if (sh_live[s]) begin
          assert (sh_since[s] == 2'd2);
          assert (u_ring.tag_frame[s] == sh_frame[s]);
          assert (sh_age[s] >= sh_behind);
        end
      end
    end
  end

  // Invariants of the read pipeline: its stages hold the request history, and a slot
  // taken at the request still holds its row while that row is among the last ROWS
  // started, and was started again less than k cycles ago otherwise
  always_comb begin
    if (rst_n) begin
      assert (u_ring.u_rd.s1_valid == h_valid[1] && u_ring.u_rd.s2_valid == h_valid[2]);
      assert (u_ring.u_rd.s3_valid == h_valid[3] && u_ring.u_rd.s4_valid == h_valid[4]);
      for (int k = 1; k <= 2; k++) begin
        if (h_valid[k]) begin
          assert (h_moved[k] <= 2'(k));
          assert (back(top_slot, AGE_W'(h_moved[k])) == h_top_slot[k]);
          for (int i = 0; i < 2; i++) begin
            if (h_age[k][i] < ROWSEQ_W'(ROWS)) begin
              assert (h_slot[k][i] == back(h_top_slot[k], AGE_W'(h_age[k][i])));
              if (AGE_W'(h_age[k][i]) + AGE_W'(h_moved[k]) < AGE_W'(ROWS)) begin
                assert (sh_age[h_slot[k][i]] == AGE_W'(h_age[k][i]) + AGE_W'(h_moved[k]));
              end else begin
                assert (sh_since[h_slot[k][i]] < 2'(k));
              end
            end
          end
        end
      end
      if (h_valid[1]) begin
        assert (u_ring.u_rd.s1_frame == h_frame[1] && u_ring.u_rd.s1_frame_ok == h_frame_ok[1]);
        assert (u_ring.u_rd.s1_top_slot == h_top_slot[1]);
        for (int i = 0; i < 2; i++) begin
          assert (u_ring.u_rd.s1_row_dist[i] == h_age[1][i]);
          assert (h_need[1][i] == (!u_ring.u_rd.s1_row_out[i] && !(&u_ring.u_rd.s1_col_const)));
        end
      end
      if (h_valid[2]) begin
        assert (u_ring.u_rd.s2_frame == h_frame[2] && u_ring.u_rd.s2_frame_ok == h_frame_ok[2]);
        for (int i = 0; i < 2; i++) begin
          assert (h_need[2][i] == (!u_ring.u_rd.s2_row_out[i] && !(&u_ring.u_rd.s2_col_const)));
          assert (u_ring.u_rd.s2_dist_ok[i] == (h_age[2][i] < ROWSEQ_W'(ROWS)));
          if (u_ring.u_rd.s2_dist_ok[i]) begin
            assert (u_ring.u_rd.s2_slot[i] == h_slot[2][i]);
          end
          if (u_ring.u_rd.row_ok[i] && h_need[2][i]) begin
            assert (stage2_live[i]);
          end
        end
      end
      if (h_valid[3]) begin
        for (int i = 0; i < 2; i++) begin
          if (u_ring.u_rd.s3_row_ok[i] && h_need[3][i]) begin
            assert (h_live[3][i]);
          end
        end
      end
    end
  end

  // Reachability: a read of two live rows, a row reported lost and a bank read of the
  // oldest row of a full ring
  always_comb begin
    if (rst_n) begin
      cover (rd.rsp_valid && rd.rsp_row_ok == 2'b11 && h_need[4] == 2'b11);
      cover (rd.rsp_valid && !rd.rsp_row_ok[0]);
      cover (u_ring.bank_rd_en != '0 && stage2_live[0] && h_need[2][0] &&
             stage2_age[0] == AGE_W'(ROWS - 1));
    end
  end

endmodule
