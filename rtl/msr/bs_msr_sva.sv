// Checker of one store ring: no bank is read without a matching row tag, writes land only
// in retired slots, and the read port answers every request exactly STORE_RD_LAT later.
// The tags are kept here, from the ring's start and completion events, with the sequence
// number each slot was started with.
module bs_msr_sva
  import bs_pkg::*;
  import bs_msr_pkg::*;
#(
    parameter int ROWS = 42,
    parameter int COLS = 640,
    localparam int RING_SLOT_W = $clog2(ROWS),
    localparam int HALF_COLS = (COLS + 1) / 2,
    localparam int DEPTH = (ROWS / 2) * HALF_COLS,
    localparam int BANK_ADDR_W = $clog2(DEPTH)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [            3:0]                  bank_rd_en,
    input logic [            3:0][BANK_ADDR_W-1:0] bank_rd_addr,
    input logic [            3:0]                  bank_wr_en,
    input logic [            3:0][BANK_ADDR_W-1:0] bank_wr_addr,
    input logic                                    adv,
    input logic [RING_SLOT_W-1:0]                  adv_slot,
    input logic                                    done,
    input logic                                    done_live,
    input logic [RING_SLOT_W-1:0]                  done_slot,
    input logic [     FTAG_W-1:0]                  done_frame,
    input logic [  MSR_IDX_W-1:0]                  done_row,
    input logic [     FTAG_W-1:0]                  rd_frame,
    input logic [  MSR_IDX_W-1:0]                  rd_row0,
    input logic [  MSR_IDX_W-1:0]                  rd_row1,
    input logic [            1:0]                  wr_valid,
    input logic [            1:0][RING_SLOT_W-1:0] wr_slot,
    input logic [RING_SLOT_W-1:0]                  top_slot,
    input logic [   ROWSEQ_W-1:0]                  top_seq,
    input logic [   ROWSEQ_W-1:0]                  newest_seq,
    input logic [   ROWSEQ_W-1:0]                  oldest_seq,
    input logic                                    req_valid,
    input logic                                    rsp_valid,
    input logic                                    rd_valid,
    input logic [            1:0]                  rd_ok,
    input logic [            1:0]                  rd_need,
    input logic [            1:0][RING_SLOT_W-1:0] rd_slot
);

  // Row tags
  logic [ROWS-1:0]                shadow_valid;
  logic [ROWS-1:0][   FTAG_W-1:0] tag_frame;
  logic [ROWS-1:0][MSR_IDX_W-1:0] tag_row;
  logic [ROWS-1:0][ ROWSEQ_W-1:0] tag_seq;
  logic                           adv_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= '0;
      adv_q <= 1'b0;
    end else begin
      adv_q <= adv;
      if (adv) begin
        shadow_valid[adv_slot] <= 1'b0;
        tag_seq[adv_slot] <= top_seq + 1'b1;
      end
      if (done && done_live) begin
        shadow_valid[done_slot] <= 1'b1;
        tag_frame[done_slot] <= done_frame;
        tag_row[done_slot] <= done_row;
      end
    end
  end

  // Slot of a bank word, decoded from the address independently of the read pipeline
  function automatic int word_slot(input int bank, input logic [BANK_ADDR_W-1:0] addr);
    return 2 * (int'(addr) / HALF_COLS) + bank / 2;
  endfunction

  function automatic int slot_distance(input int slot, input int top);
    return (top >= slot) ? top - slot : top + ROWS - slot;
  endfunction

  for (genvar b = 0; b < 4; b++) begin : g_bank
    a_read_tag :
    assert property (@(posedge clk) disable iff (!rst_n) bank_rd_en[b] |-> word_slot(
        b, bank_rd_addr[b]
    ) < ROWS && shadow_valid[word_slot(
        b, bank_rd_addr[b]
    )] && tag_frame[word_slot(
        b, bank_rd_addr[b]
    )] == rd_frame && (tag_row[word_slot(
        b, bank_rd_addr[b]
    )] == rd_row0 || tag_row[word_slot(
        b, bank_rd_addr[b]
    )] == rd_row1))
    else $error("bank %0d read without a matching row tag", b);

    a_read_recent :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_rd_en[b] |-> top_seq - tag_seq[word_slot(b, bank_rd_addr[b])] < ROWSEQ_W'(ROWS))
    else $error("bank %0d read of a row older than the ring", b);

    a_write_retired :
    assert property (@(posedge clk) disable iff (!rst_n) bank_wr_en[b] |-> !shadow_valid[word_slot(
        b, bank_wr_addr[b]
    )])
    else $error("bank %0d written in a live slot", b);
  end

  // A row reported ok that the border rule sends to the store is live in its slot, with
  // the requested frame tag and row, and among the last ROWS started
  for (genvar i = 0; i < 2; i++) begin : g_row
    a_ok_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_valid && rd_ok[i] && rd_need[i] |-> shadow_valid[rd_slot[i]]
            && tag_frame[rd_slot[i]] == rd_frame
            && tag_row[rd_slot[i]] == (i == 0 ? rd_row0 : rd_row1)
            && top_seq - tag_seq[rd_slot[i]] < ROWSEQ_W'(ROWS))
    else $error("row %0d reported ok without its live row", i);
  end

  // The write side completes only started rows, and a live row two cycles after its start
  // at the earliest, so that a read checked against an old tag cannot meet the new row
  a_done_started :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> top_seq != newest_seq || adv)
  else $error("ring completed a row that was not started");

  a_live_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && done_live |-> top_seq != newest_seq && !(adv_q && top_seq == newest_seq + 1'b1))
  else $error("row completed live in the cycle after its start");

  a_write_ports_apart :
  assert property (@(posedge clk) disable iff (!rst_n) &wr_valid |-> wr_slot[0][0] != wr_slot[1][0])
  else $error("both write ports on one slot parity");

  for (genvar p = 0; p < 2; p++) begin : g_port
    a_write_started :
    assert property (@(posedge clk) disable iff (!rst_n) wr_valid[p] |-> slot_distance(
        int'(wr_slot[p]), int'(top_slot)
    ) <= 2)
    else $error("write port %0d outside the started rows", p);
  end

  a_newest_behind_top :
  assert property (@(posedge clk) disable iff (!rst_n) (top_seq - newest_seq) <= ROWSEQ_W'(3))
  else $error("ring completed a row that was not started");

  a_oldest_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      (top_seq - oldest_seq + 1'b1) <= ROWSEQ_W'(ROWS))
  else $error("ring holds more rows than slots");

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> ##STORE_RD_LAT rsp_valid)
  else $error("read port response missing");

  a_no_spurious_response :
  assert property (@(posedge clk) disable iff (!rst_n) !req_valid |-> ##STORE_RD_LAT !rsp_valid)
  else $error("read port response without a request");

endmodule
