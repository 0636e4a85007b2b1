// Queue between the sampling logic of a scale and its Haar side. Events pass straight
// through while the Haar side is free. While it is busy with the end of a frame (the
// replay of a cut frame's last row, the closure and the end rows), the next frame's events
// wait in a RAM, and the frame ends that arrive meanwhile wait in a short queue with the
// position of the event they follow, so that events and ends leave in arrival order. The
// last SPARE entries are kept for the events that arrive after the queue reports itself
// full, while the Haar side finishes without replays.
module bs_msr_hold #(
    parameter int DEPTH = 64,
    parameter int DATA_W = 32,
    parameter int END_W = 32,
    parameter int ENDS = 2,
    parameter int SPARE = 48,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int END_IDX_W = (ENDS > 1) ? $clog2(ENDS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Events and frame ends of the sampling logic, an end after the event of its cycle
    input logic              in_valid,
    input logic [DATA_W-1:0] in_data,
    input logic              in_end,
    input logic [ END_W-1:0] in_end_data,

    // Haar side
    input  logic              busy,
    output logic              out_valid,
    output logic [DATA_W-1:0] out_data,
    output logic              end_valid,
    output logic [ END_W-1:0] end_data,

    // Waiting end displaced by a later one, whose frame closes at once
    output logic              displaced_valid,
    output logic [ END_W-1:0] displaced_data,

    // Near full, so no replay may start or go on
    output logic full,

    // For the checker
    output logic overflow,
    output logic end_merge_late
);

  // Pointers count one past the address range, so that full and empty differ.
  logic [  ADDR_W:0] wr_ptr;
  logic [  ADDR_W:0] rd_ptr;
  logic              inflight;
  logic              stored;
  logic              issue;
  logic              bypass;
  logic              push;
  logic [DATA_W-1:0] ram_data;

  // Frame ends
  logic [ENDS-1:0]                  end_busy;
  logic [ENDS-1:0][     ADDR_W:0]   end_pos;
  logic [ENDS-1:0][    END_W-1:0]   end_store;
  logic [END_IDX_W-1:0]             end_head;
  logic [END_IDX_W-1:0]             end_tail;
  logic [END_IDX_W-1:0]             end_last;
  logic                             end_waiting;
  logic                             end_at_head;
  logic                             end_bypass;
  logic                             end_pop;
  logic                             end_push;
  logic                             end_merge;

  assign stored = wr_ptr != rd_ptr;
  assign end_waiting = end_busy[end_head];
  assign end_at_head = end_waiting && rd_ptr == end_pos[end_head];

  assign issue = !busy && stored && !end_at_head;
  assign bypass = in_valid && !busy && !stored && !inflight && !end_waiting;
  assign push = in_valid && !bypass;

  // An end with nothing before it still queued is taken in its own cycle, as a whole
  // frame's end always is.
  assign end_bypass = in_end && !end_waiting && !busy && !stored && !push;
  assign end_pop = end_at_head && !busy;
  assign end_push = in_end && !end_bypass && !end_busy[end_tail];
  assign end_merge = in_end && !end_bypass && end_busy[end_tail];
  assign end_last = (end_tail == '0) ? END_IDX_W'(ENDS - 1) : end_tail - 1'b1;

  assign out_valid = inflight || bypass;
  assign out_data = inflight ? ram_data : in_data;
  assign end_valid = end_bypass || end_pop;
  assign end_data = end_waiting ? end_store[end_head] : in_end_data;
  assign displaced_valid = end_merge;
  assign displaced_data = end_store[end_last];

  // With every place for an end taken the Haar side stops its replays and takes the next
  // end once the events queued before it have left. An end that comes before that takes
  // the place of the last end, and its end rows reach past that frame's rows. The displaced frame is closed at
  // once by the scale logic. The scale refuses every frame that starts while four ends
  // wait, so the displacing frame has sent no event and none lies between the two ends.
  assign full = (wr_ptr - rd_ptr) >= (ADDR_W + 1)'(DEPTH - SPARE) || end_busy[end_tail];
  assign overflow = push && (wr_ptr - rd_ptr) == (ADDR_W + 1)'(DEPTH);
  assign end_merge_late = end_merge && (end_pos[end_last] != wr_ptr + (ADDR_W + 1)'(push));

  bs_ram_1r1w_small #(
      .DEPTH (DEPTH),
      .WIDTH (DATA_W),
      .RD_LAT(1)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr[ADDR_W-1:0]),
      .wr_data(in_data),
      .rd_en  (issue),
      .rd_addr(rd_ptr[ADDR_W-1:0]),
      .rd_data(ram_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      inflight <= 1'b0;
      end_busy <= '0;
      end_head <= '0;
      end_tail <= '0;
    end else begin
      if (push || bypass) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (issue || bypass) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      inflight <= issue;
      if (end_pop) begin
        end_busy[end_head] <= 1'b0;
        end_head <= (end_head == END_IDX_W'(ENDS - 1)) ? '0 : end_head + 1'b1;
      end
      if (end_push) begin
        end_busy[end_tail] <= 1'b1;
        end_tail <= (end_tail == END_IDX_W'(ENDS - 1)) ? '0 : end_tail + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (end_push) begin
      end_pos[end_tail]   <= wr_ptr + (ADDR_W + 1)'(push);
      end_store[end_tail] <= in_end_data;
    end
    if (end_merge) begin
      end_store[end_last] <= in_end_data;
    end
  end

endmodule
