// Statistics counters of one stream. Every event that hits a counter in a cycle is added,
// one cycle after it is decoded, and a read of the first counter snapshots the others.
module bs_regs_stats
  import bs_pkg::*;
  import bs_regs_pkg::*;
#(
    parameter int STREAM_ID   = 0,
    parameter int NUM_SOURCES = 8
) (
    input logic clk,
    input logic rst_n,

    input bs_resolve_t [NUM_SOURCES-1:0] resolves,
    input bs_adm_evt_t                   adm_evt,
    input bs_iig_evt_t                   iig_evt,
    input logic                          det_overrun,
    input logic                          ring_full_evt,
    input logic                          frame_done,
    input logic                          match_written,
    input logic                          match_found,
    input logic                          match_not_stored,
    input logic                          match_drop_full,
    input logic                          match_drop_window,
    input logic                          match_drop_bus,

    input logic clear,
    input logic snapshot,

    output logic [NUM_STATS-1:0][STAT_W-1:0] live,
    output logic [NUM_STATS-1:0][STAT_W-1:0] held
);

  localparam int INC_W = $clog2(NUM_SOURCES + 2);

  logic [NUM_STATS-1:0][INC_W-1:0] events;
  logic [NUM_STATS-1:0][INC_W-1:0] pending;

  // Decode
  function automatic logic [INC_W-1:0] count_reason(input bs_resolve_t [NUM_SOURCES-1:0] src,
                                                    input bs_reason_e reason);
    logic [INC_W-1:0] total;
    total = '0;
    for (int i = 0; i < NUM_SOURCES; i++) begin
      if (src[i].valid && (32'(src[i].stream) == STREAM_ID) && (src[i].reason == reason)) begin
        total = total + 1'b1;
      end
    end
    return total;
  endfunction

  always_comb begin
    events = '0;
    events[STAT_CANDIDATES] = INC_W'(adm_evt.candidate);
    events[STAT_ADMITTED] = INC_W'(adm_evt.admitted);
    events[STAT_REJ_CELL] = INC_W'(adm_evt.rej_cell);
    events[STAT_REJ_FRAME] = INC_W'(adm_evt.rej_frame);
    events[STAT_REJ_QUEUE] = INC_W'(adm_evt.rej_queue);
    events[STAT_EMITTED] = count_reason(resolves, RSN_EMITTED);
    events[STAT_DROP_DEADLINE] = count_reason(resolves, RSN_DEADLINE);
    events[STAT_DROP_RING_FULL] = count_reason(resolves, RSN_RING_FULL);
    events[STAT_DROP_ROW_LOST] = count_reason(resolves, RSN_ROW_LOST);
    events[STAT_DROP_STALE] = count_reason(resolves, RSN_STALE);
    events[STAT_DROP_WINDOW] = count_reason(resolves, RSN_WINDOW);
    events[STAT_DROP_BUS_ERROR] = count_reason(resolves, RSN_BUS_ERROR);
    events[STAT_RING_FULL] = INC_W'(ring_full_evt);
    events[STAT_INGRESS_ERR] = INC_W'(iig_evt.ingress_err);
    events[STAT_TIMING_ERR] = INC_W'(iig_evt.timing_err);
    events[STAT_OVERRUN_ERR] = INC_W'(det_overrun);
    events[STAT_FRAMES] = INC_W'(frame_done);
    events[STAT_MATCH_ENTRIES] = INC_W'(match_written);
    events[STAT_MATCH_FOUND] = INC_W'(match_found);
    events[STAT_MATCH_NOT_STORED] = INC_W'(match_not_stored);
    events[STAT_MATCH_DROP_FULL] = INC_W'(match_drop_full);
    events[STAT_MATCH_DROP_WINDOW] = INC_W'(match_drop_window);
    events[STAT_MATCH_DROP_BUS] = INC_W'(match_drop_bus);
  end

  // Count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      live    <= '0;
      held    <= '0;
    end else begin
      pending <= events;
      for (int i = 0; i < NUM_STATS; i++) begin
        live[i] <= clear ? '0 : live[i] + STAT_W'(pending[i]);
      end
      if (clear) begin
        held <= '0;
      end else if (snapshot) begin
        held <= live;
      end
    end
  end

endmodule
