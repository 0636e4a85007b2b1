// Ring indices of one stream. Indices count records modulo 2N and the slot of an index is
// tracked alongside it, so no unit ever divides by the ring size. The ring settings are
// copied when the output epoch changes, and the indices restart and the ring epoch steps
// only if the ring moved.
module bs_wr_ring
  import bs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [    ADDR_W-1:0] cfg_base,
    input logic [RING_IDX_W-1:0] cfg_records,
    input logic [RING_IDX_W-1:0] cfg_thresh,
    input logic [   EPOCH_W-1:0] out_epoch,

    input logic issue,
    input logic commit,
    input logic bus_error,

    input logic                  cons_wr,
    input logic [RING_IDX_W-1:0] cons_wr_idx,
    input logic [   EPOCH_W-1:0] cons_wr_epoch,

    output logic [RING_IDX_W-1:0] alloc_idx,
    output logic [RING_IDX_W-1:0] alloc_slot,
    output logic [    ADDR_W-1:0] ring_base,
    output logic [RING_IDX_W-1:0] prod_idx,
    output logic [RING_IDX_W-1:0] cons_idx,
    output logic [   EPOCH_W-1:0] ring_epoch,
    output logic [  RING_IDX_W:0] fill,
    output logic                  room,
    output logic                  full,
    output logic                  full_evt,
    output logic                  thresh,
    output logic                  halted
);

  localparam int FILL_W = RING_IDX_W + 1;

  logic [   EPOCH_W-1:0] epoch_seen;
  logic [RING_IDX_W-1:0] ring_size;
  logic [RING_IDX_W-1:0] prod_slot;
  logic                  switching;
  logic                  ring_moved;
  logic [   EPOCH_W-1:0] ring_epoch_next;
  logic                  cons_take;

  logic [    FILL_W-1:0] two_n;
  logic [    FILL_W-1:0] alloc_inc;
  logic [    FILL_W-1:0] alloc_slot_inc;
  logic [    FILL_W-1:0] prod_inc;
  logic [    FILL_W-1:0] prod_slot_inc;

  logic [    FILL_W-1:0] fill_diff;
  logic [    FILL_W-1:0] alloc_diff;
  logic [    FILL_W-1:0] size_q;
  logic [    FILL_W-1:0] two_n_q;
  logic [    FILL_W-1:0] neg_size_q;
  logic                  full_q;

  // Output epoch switch
  assign switching = (out_epoch != epoch_seen);
  assign ring_moved = switching && ((cfg_base != ring_base) || (cfg_records != ring_size));
  assign ring_epoch_next = ring_moved ? ring_epoch + 1'b1 : ring_epoch;
  assign cons_take = cons_wr && (cons_wr_epoch == ring_epoch_next);

  // Index steps, wrapping at 2N and N
  assign two_n = {ring_size, 1'b0};
  assign alloc_inc = FILL_W'(alloc_idx) + 1'b1;
  assign alloc_slot_inc = FILL_W'(alloc_slot) + 1'b1;
  assign prod_inc = FILL_W'(prod_idx) + 1'b1;
  assign prod_slot_inc = FILL_W'(prod_slot) + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_seen <= '0;
      ring_base  <= '0;
      ring_size  <= '0;
      ring_epoch <= '0;
      alloc_idx  <= '0;
      alloc_slot <= '0;
      prod_idx   <= '0;
      prod_slot  <= '0;
      cons_idx   <= '0;
      halted     <= 1'b0;
    end else begin
      epoch_seen <= out_epoch;
      ring_epoch <= ring_epoch_next;

      if (ring_moved) begin
        ring_base  <= cfg_base;
        ring_size  <= cfg_records;
        alloc_idx  <= '0;
        alloc_slot <= '0;
        prod_idx   <= '0;
        prod_slot  <= '0;
      end else if (switching) begin
        // Records issued after a bus error never committed, so allocation restarts at P
        alloc_idx  <= prod_idx;
        alloc_slot <= prod_slot;
      end else begin
        if (issue) begin
          alloc_idx <= (alloc_inc == two_n) ? '0 : alloc_inc[RING_IDX_W-1:0];
          alloc_slot <= (alloc_slot_inc == FILL_W'(ring_size)) ? '0 : alloc_slot_inc[RING_IDX_W-1:0];
        end
        if (commit) begin
          prod_idx  <= (prod_inc == two_n) ? '0 : prod_inc[RING_IDX_W-1:0];
          prod_slot <= (prod_slot_inc == FILL_W'(ring_size)) ? '0 : prod_slot_inc[RING_IDX_W-1:0];
        end
      end

      if (cons_take) begin
        cons_idx <= cons_wr_idx;
      end else if (ring_moved) begin
        cons_idx <= '0;
      end

      if (switching) begin
        halted <= 1'b0;
      end else if (bus_error) begin
        halted <= 1'b1;
      end
    end
  end

  // Fill and room, two stages behind the indices
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_diff  <= '0;
      alloc_diff <= '0;
      size_q     <= '0;
      two_n_q    <= '0;
      neg_size_q <= '0;
      fill       <= '0;
      room       <= 1'b0;
      full_q     <= 1'b0;
      full_evt   <= 1'b0;
      thresh     <= 1'b0;
    end else begin
      fill_diff <= FILL_W'(prod_idx) - FILL_W'(cons_idx);
      alloc_diff <= FILL_W'(alloc_idx) - FILL_W'(cons_idx);
      size_q <= FILL_W'(ring_size);
      two_n_q <= two_n;
      neg_size_q <= -FILL_W'(ring_size);

      fill <= fill_diff[FILL_W-1] ? (fill_diff + two_n_q) : fill_diff;
      // A negative difference d means d + 2N records, which is below N exactly when d < -N
      room <= alloc_diff[FILL_W-1] ? ($signed(
          alloc_diff
      ) < $signed(
          neg_size_q
      )) : (alloc_diff < size_q);

      full_q <= full;
      full_evt <= full && !full_q;
      thresh <= (cfg_thresh != '0) && (fill >= FILL_W'(cfg_thresh));
    end
  end

  assign full = (size_q != '0) && (fill == size_q);

endmodule
