// Checker of the matcher's compare engine: handshakes, its FIFOs, the walk and its cycle
// bounds.
module bs_match_engine_sva
  import bs_pkg::*;
  import bs_match_pkg::*;
#(
    parameter  int MATCH_PTS = 2560,
    localparam int ER_ADDR_W = $clog2(MATCH_REGIONS * MATCH_PTS),
    localparam int COUNT_W   = $clog2(ENTRY_FIFO_DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    // Query and settings at the start
    input logic                     q_valid,
    input logic                     q_ready,
    input logic [MATCH_SHIFT_W-1:0] q_shift,
    input logic [MATCH_VISIT_W-1:0] q_visit_max,
    input logic                     walking,
    input logic                     idle,

    // Table reads
    input logic                     er_en,
    input logic [     STREAM_W-1:0] er_stream,
    input logic [    ER_ADDR_W-1:0] er_addr,
    input logic                     hr_en,
    input logic [     STREAM_W-1:0] hr_stream,
    input logic [    MREGION_W-1:0] hr_region,
    input logic [     MCOUNT_W-1:0] hr_count,
    input logic                     visit,
    input logic                     link_visit,
    input logic [      MSLOT_W-1:0] link,
    input logic                     head_arrive,
    input logic [     STREAM_W-1:0] walk_stream,
    input logic [    MREGION_W-1:0] walk_region,
    input logic [    ER_ADDR_W-1:0] walk_base,
    input logic                     walk_active,
    input logic                     walk_done,
    input logic [MATCH_VISIT_W-1:0] walk_budget,
    input logic [     MCOUNT_W-1:0] walk_left,
    input logic                     head_push,
    input logic                     head_pop,
    input logic [              3:0] head_count,

    // Contexts, entries and reservations
    input logic                           ctx_push,
    input logic                           ctx_pop,
    input logic            [ COUNT_W-1:0] ctx_count,
    input logic                           fifo_push,
    input logic            [ COUNT_W-1:0] fifo_count,
    input logic            [ COUNT_W-1:0] reserved,
    input logic                           entry_valid,
    input logic                           entry_ready,
    input logic            [STREAM_W-1:0] entry_stream,
    input bs_match_entry_t                entry_data
);
  localparam int HEAD_FIFO_DEPTH = 8;
  localparam int OCCUPANCY_SLACK = 16;
  localparam int LATENCY_SLACK = 32;
  localparam int VISIT_W = 16;

  logic take;
  assign take = q_valid && q_ready;

  // Handshakes
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> !walking && 32'(reserved) < ENTRY_FIFO_DEPTH);

  a_settings :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> 32'(q_shift) >= MATCH_SHIFT_MIN && q_visit_max != '0
               && 32'(q_visit_max) <= MATCH_VISIT_MAX);

  a_entry_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid && !entry_ready |=> entry_valid && $stable(
      {entry_stream, entry_data}
  ));

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !take && !walking && !entry_valid);

  // FIFOs: entries, query contexts and buffered heads
  a_entry_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push |-> 32'(fifo_count) < ENTRY_FIFO_DEPTH || (entry_valid && entry_ready));

  a_entry_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_count <= reserved && 32'(reserved) <= ENTRY_FIFO_DEPTH);

  a_entry_valid :
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid == (fifo_count != '0));

  a_ctx_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_push |-> 32'(ctx_count) < ENTRY_FIFO_DEPTH);

  a_ctx_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_pop |-> ctx_count != '0);

  a_head_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_push |-> 32'(head_count) < HEAD_FIFO_DEPTH || head_pop);

  a_head_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_count != '0);

  // One visit per clock while a bucket has entries left and the budget is not spent
  a_visit_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_active && walk_budget != '0 && (walk_left != '0 || head_count != '0)
      |-> visit && er_en);

  // Reads of a walk stay in its stream and in its previous frame's region
  a_visit_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      visit |-> er_stream == walk_stream && er_addr >= walk_base
                && 32'(er_addr) < 32'(walk_base) + MATCH_PTS);

  a_head_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      hr_en |-> hr_stream == walk_stream && hr_region == walk_region);

  a_link_slot :
  assert property (@(posedge clk) disable iff (!rst_n) link_visit |-> 32'(link) < MATCH_PTS);

  // Visits never outrun the counts read, and a walk visits min(count, VISIT_MAX) entries
  logic [VISIT_W-1:0] visits;
  logic [VISIT_W-1:0] counted;
  logic [VISIT_W-1:0] visits_now;
  logic [VISIT_W-1:0] counted_now;
  logic [VISIT_W-1:0] visit_max;
  logic [VISIT_W-1:0] age;

  assign visits_now  = visits + VISIT_W'(visit);
  assign counted_now = counted + (head_arrive ? VISIT_W'(hr_count) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      visits  <= '0;
      counted <= '0;
      age     <= '0;
    end else if (take) begin
      visits    <= '0;
      counted   <= '0;
      age       <= VISIT_W'(1);
      visit_max <= VISIT_W'(q_visit_max);
    end else begin
      visits  <= visits_now;
      counted <= counted_now;
      if (walking) age <= age + 1'b1;
    end
  end

  a_visits_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      walking |-> visits_now <= counted_now && visits_now <= visit_max);

  a_visits_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_done |-> visits_now == ((counted_now < visit_max) ? counted_now : visit_max));

  // The next query can start at most V + 16 cycles after this one
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_done |-> 32'(age) + 1 <= 32'(visits_now) + OCCUPANCY_SLACK);

  // Entry on the interface at most V + 32 cycles after the start, when the FIFO is empty
  localparam int CTX_PTR_W = $clog2(ENTRY_FIFO_DEPTH);
  logic [         31:0] cycle;
  logic [         31:0] start_cycle;
  logic [         31:0] due         [ENTRY_FIFO_DEPTH];
  logic [CTX_PTR_W-1:0] due_wr;
  logic [CTX_PTR_W-1:0] due_rd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle  <= '0;
      due_wr <= '0;
      due_rd <= '0;
    end else begin
      cycle <= cycle + 1'b1;
      if (walk_done) begin
        due[due_wr] <= start_cycle + 32'(visits_now) + LATENCY_SLACK;
        due_wr <= due_wr + 1'b1;
      end
      if (fifo_push) due_rd <= due_rd + 1'b1;
    end
    if (take) start_cycle <= cycle;
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> cycle + 1 <= due[due_rd]);

endmodule
