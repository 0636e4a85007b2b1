// Checker of the admission queues: occupancy limits, heads held until popped, refill time,
// and every admitted point popped once, in admission order.
module bs_adm_queue_sva
  import bs_pkg::*;
  import bs_adm_pkg::*;
#(
    parameter int QUEUE_DEPTH = 16,
    localparam int OCC_W = $clog2(QUEUE_DEPTH) + 1
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  wr_en,
    input logic      [   SCALE_W-1:0]            wr_scale,
    // The order check follows a point by its frame, number and position
    /* verilator lint_off UNUSEDSIGNAL */
    input adm_entry_t                            wr_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NUM_SCALES-1:0]            full,
    input logic      [NUM_SCALES-1:0]            pop,
    input logic      [NUM_SCALES-1:0]            head_valid,
    input bs_point_t [NUM_SCALES-1:0]            head,
    input logic      [NUM_SCALES-1:0][OCC_W-1:0] stored,
    input logic      [NUM_SCALES-1:0][OCC_W-1:0] occupancy
);

  logic [NUM_SCALES-1:0] held_q;
  bs_point_t [NUM_SCALES-1:0] head_q;
  int refill_wait[NUM_SCALES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
      head_q <= '0;
      for (int s = 0; s < NUM_SCALES; s++) begin
        refill_wait[s] <= 0;
      end
    end else begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        held_q[s] <= head_valid[s] && !pop[s];
        refill_wait[s] <= (!head_valid[s] && (stored[s] != '0)) ? refill_wait[s] + 1 : 0;
      end
      head_q <= head;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!wr_en || !full[wr_scale]);
      for (int s = 0; s < NUM_SCALES; s++) begin
        assert (occupancy[s] <= OCC_W'(QUEUE_DEPTH));
        assert (stored[s] <= occupancy[s]);
        assert (!pop[s] || head_valid[s]);
        assert (!held_q[s] || (head_valid[s] && (head[s] == head_q[s])));
        assert (refill_wait[s] < ADM_HEAD_REFILL_MAX);
      end
    end
  end

`ifndef FORMAL
  // Points admitted and not yet popped, per scale in admission order
  typedef struct packed {
    logic [EPOCH_W-1:0]     epoch;
    logic [FTAG_W-1:0]      frame;
    logic [FRAME_NUM_W-1:0] frame_num;
    logic [COORD_W-1:0]     x;
    logic [COORD_W-1:0]     y;
  } point_id_t;

  point_id_t admitted[NUM_SCALES][$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        admitted[s].delete();
      end
    end else begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        if (pop[s] && head_valid[s] && admitted[s].size() != 0) begin
          void'(admitted[s].pop_front());
        end
      end
      if (wr_en) begin
        admitted[wr_scale].push_back(point_id_t'{wr_entry.epoch, wr_entry.frame,
                                                 wr_entry.frame_num, wr_entry.x, wr_entry.y});
      end
    end
  end

  for (genvar s = 0; s < NUM_SCALES; s++) begin : g_order
    a_pop_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop[s] && head_valid[s] |-> admitted[s].size() != 0
            && admitted[s][0] == point_id_t'{head[s].epoch, head[s].frame, head[s].frame_num,
                                             head[s].x, head[s].y})
    else $error("scale %0d popped a point out of admission order", s);

    a_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(occupancy[s]) == admitted[s].size())
    else $error("scale %0d holds %0d points, %0d admitted and not popped", s, occupancy[s],
                admitted[s].size());
  end

  for (genvar s = 0; s < NUM_SCALES; s++) begin : g_scale
    a_head_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid[s] && !pop[s] |=> head_valid[s] && $stable(
        head[s]
    ));
    a_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) pop[s] |-> head_valid[s]);
    a_occupancy :
    assert property (@(posedge clk) disable iff (!rst_n) occupancy[s] <= OCC_W'(QUEUE_DEPTH));
  end
`endif

endmodule
