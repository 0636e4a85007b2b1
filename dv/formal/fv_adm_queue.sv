// Formal harness of the admission queues of one stream (bs_adm_queue), four scales of
// four entries. One admitted point, picked freely, is followed through its queue.
module fv_adm_queue
  import bs_pkg::*;
  import bs_adm_pkg::*;
(
    input logic clk,

    input logic                                                 wr_en,
    input logic       [   SCALE_W-1:0]                          wr_scale,
    input adm_entry_t                                           wr_entry,
    input logic       [NUM_SCALES-1:0]                          pop,
    input logic       [NUM_SCALES-1:0][(1<<FTAG_W)-1:0][ROWSEQ_W-1:0] fbase,
    input logic                                                 watch
);

  localparam int QD = 4;
  localparam int PTR_W = $clog2(QD);
  localparam int OCC_W = PTR_W + 1;
  localparam int ID_W = 4;

  // Reset in the first cycle only
  logic init = 1'b1;
  logic rst_n;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  logic      [NUM_SCALES-1:0] full;
  logic      [NUM_SCALES-1:0] head_valid;
  bs_point_t [NUM_SCALES-1:0] head;

  bs_adm_queue #(
      .STREAM_ID  (1),
      .QUEUE_DEPTH(QD)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_en     (wr_en),
      .wr_scale  (wr_scale),
      .wr_entry  (wr_entry),
      .pop       (pop),
      .fbase     (fbase),
      .full      (full),
      .head_valid(head_valid),
      .head      (head)
  );

  // bs_adm writes only into a queue that is not full, and bs_sched pops only valid heads
  // (both proved on their own units). The point is identified by a small frame number,
  // and the fields it only carries are held at zero.
  always_comb begin
    if (init) begin
      assume (!wr_en && pop == '0);
    end
    if (wr_en) begin
      assume (!full[wr_scale]);
    end
    assume ((pop & ~head_valid) == '0);
    assume (wr_entry.frame_num < FRAME_NUM_W'(1 << ID_W) && wr_entry.x == '0 &&
            wr_entry.y == '0 && wr_entry.sigma == '0 && wr_entry.response == '0 &&
            !wr_entry.lap_sign && wr_entry.ori_top == '0 && wr_entry.ori_bot == '0 &&
            wr_entry.desc_top == '0 && wr_entry.desc_bot == '0);
  end

  // Points per queue, counted from the two sides
  logic [NUM_SCALES-1:0][OCC_W-1:0] count;
  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SCALES; s++) begin
      if (init) begin
        count[s] <= '0;
      end else begin
        count[s] <= count[s] + OCC_W'(wr_en && wr_scale == SCALE_W'(s)) - OCC_W'(pop[s]);
      end
    end
  end

  // The watched point: its queue, the points ahead of it, and whether it has left
  logic                 armed;
  logic                 gone;
  logic [  SCALE_W-1:0] w_scale;
  adm_entry_t           w_entry;
  logic [    OCC_W-1:0] ahead;
  logic                 w_pop;
  logic [          2:0] pops_after;

  assign w_pop = armed && !gone && pop[w_scale] && ahead == '0;

  always_ff @(posedge clk) begin
    if (init) begin
      armed <= 1'b0;
      gone <= 1'b0;
      ahead <= '0;
      pops_after <= '0;
    end else begin
      if (!armed && wr_en && watch) begin
        armed <= 1'b1;
        w_scale <= wr_scale;
        w_entry <= wr_entry;
        ahead <= count[wr_scale] - OCC_W'(pop[wr_scale]);
      end else if (armed && !gone && pop[w_scale]) begin
        if (ahead == '0) begin
          gone <= 1'b1;
        end else begin
          ahead <= ahead - 1'b1;
        end
      end
      if (gone && pop[w_scale] && pops_after != '1) begin
        pops_after <= pops_after + 1'b1;
      end
    end
  end

  function automatic logic same(input bs_point_t point, input adm_entry_t entry,
                                input logic [SCALE_W-1:0] scale);
    return point.stream == STREAM_W'(1) && point.scale == scale && point.epoch == entry.epoch &&
        point.frame == entry.frame && point.frame_num == entry.frame_num;
  endfunction

  // Exactly once: the watched point is the head of its queue exactly when the points
  // admitted ahead of it have been popped, until its own pop, and it is popped once.
  // Together with the counts this makes the pops of each queue the admissions in order.
  always_comb begin
    if (rst_n) begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        assert (count[s] <= OCC_W'(QD));
        assert (u_queue.occupancy[s] == count[s]);
        assert (full[s] == (count[s] == OCC_W'(QD)));
      end
      if (armed && !gone) begin
        assert (ahead < count[w_scale]);
        if (ahead == '0 && head_valid[w_scale]) begin
          assert (same(head[w_scale], w_entry, w_scale));
        end
      end
      if (w_pop) begin
        assert (head_valid[w_scale] && same(head[w_scale], w_entry, w_scale));
      end
    end
  end

  // Invariants for the induction: the queue holds its heads, the fetches in flight and
  // the stored points, and the watched point sits in the RAM at its place until fetched
  logic [NUM_SCALES-1:0][1:0] in_flight;
  always_comb begin
    for (int s = 0; s < NUM_SCALES; s++) begin
      in_flight[s] = 2'(u_queue.fetch1_valid && u_queue.fetch1_scale == SCALE_W'(s)) +
          2'(u_queue.fetch2_valid && u_queue.fetch2_scale == SCALE_W'(s));
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        assert (in_flight[s] <= 2'd1);
        assert (u_queue.stored[s] <= OCC_W'(QD));
        assert ((OCC_W + 1)'(count[s]) == (OCC_W + 1)'(head_valid[s]) +
                (OCC_W + 1)'(in_flight[s]) + (OCC_W + 1)'(u_queue.stored[s]));
        assert (PTR_W'(u_queue.wr_ptr[s] - u_queue.rd_ptr[s]) == PTR_W'(u_queue.stored[s]));
        assert (!(head_valid[s] && in_flight[s] != '0));
      end
      if (armed && !gone) begin
        logic [OCC_W-1:0] in_front;
        in_front = OCC_W'(head_valid[w_scale]) + OCC_W'(in_flight[w_scale]);
        if (ahead >= in_front) begin
          assert (u_queue.u_ram.g_array.mem[{w_scale, PTR_W'(u_queue.rd_ptr[w_scale] +
                                                             PTR_W'(ahead - in_front))}] ==
                  w_entry);
        end
      end
    end
  end

  // Reachability: the watched point popped behind three others, and a full queue
  always_comb begin
    if (rst_n) begin
      cover (gone && pops_after == 3'd1);
      cover (w_pop && count[w_scale] == OCC_W'(QD));
    end
  end

endmodule
