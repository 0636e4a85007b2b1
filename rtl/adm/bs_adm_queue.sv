// Four scale queues of one stream in one two-port RAM, each with a prefetched head.
// One RAM read per cycle refills an empty head register, round robin over the scales, and
// the frame base of the point's frame is added on the way so that heads carry sequence
// numbers.
module bs_adm_queue
  import bs_pkg::*;
  import bs_adm_pkg::*;
#(
    parameter int STREAM_ID = 0,
    parameter int QUEUE_DEPTH = 16,
    localparam int PTR_W = $clog2(QUEUE_DEPTH),
    localparam int OCC_W = PTR_W + 1
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       wr_en,
    input  logic       [   SCALE_W-1:0]                                wr_scale,
    input  adm_entry_t                                                 wr_entry,
    input  logic       [NUM_SCALES-1:0]                                pop,
    input  logic       [NUM_SCALES-1:0][(1<<FTAG_W)-1:0][ROWSEQ_W-1:0] fbase,
    output logic       [NUM_SCALES-1:0]                                full,
    output logic       [NUM_SCALES-1:0]                                head_valid,
    output bs_point_t  [NUM_SCALES-1:0]                                head
);

  localparam int RAM_DEPTH = NUM_SCALES * QUEUE_DEPTH;
  localparam int RAM_ADDR_W = SCALE_W + PTR_W;
  localparam int ENTRY_W = $bits(adm_entry_t);

  logic [NUM_SCALES-1:0][PTR_W-1:0] wr_ptr;
  logic [NUM_SCALES-1:0][PTR_W-1:0] rd_ptr;
  logic [NUM_SCALES-1:0][OCC_W-1:0] stored;
  logic [NUM_SCALES-1:0][OCC_W-1:0] occupancy;
  logic [NUM_SCALES-1:0] loading;
  logic [NUM_SCALES-1:0] need;

  logic rd_en;
  logic [SCALE_W-1:0] rd_scale;
  logic [SCALE_W-1:0] rr_next;
  logic [RAM_ADDR_W-1:0] rd_addr;
  logic [ENTRY_W-1:0] rd_data;
  adm_entry_t rd_entry;

  logic fetch1_valid;
  logic [SCALE_W-1:0] fetch1_scale;
  logic fetch2_valid;
  logic [SCALE_W-1:0] fetch2_scale;

  bs_ram_1r1w #(
      .DEPTH (RAM_DEPTH),
      .WIDTH (ENTRY_W),
      .RD_LAT(2)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr({wr_scale, wr_ptr[wr_scale]}),
      .wr_data(wr_entry),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Refill arbitration
  always_comb begin
    for (int s = 0; s < NUM_SCALES; s++) begin
      need[s] = !head_valid[s] && !loading[s] && (stored[s] != '0);
    end
    rd_en = 1'b0;
    rd_scale = rr_next;
    for (int i = NUM_SCALES - 1; i >= 0; i--) begin
      if (need[SCALE_W'(rr_next+SCALE_W'(i))]) begin
        rd_en = 1'b1;
        rd_scale = SCALE_W'(rr_next + SCALE_W'(i));
      end
    end
  end

  assign rd_addr = {rd_scale, rd_ptr[rd_scale]};

  // Pointers and counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      stored <= '0;
      occupancy <= '0;
      rr_next <= '0;
    end else begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        logic wr_here;
        logic rd_here;
        wr_here = wr_en && (wr_scale == SCALE_W'(s));
        rd_here = rd_en && (rd_scale == SCALE_W'(s));
        if (wr_here) begin
          wr_ptr[s] <= wr_ptr[s] + 1'b1;
        end
        if (rd_here) begin
          rd_ptr[s] <= rd_ptr[s] + 1'b1;
        end
        stored[s] <= stored[s] + OCC_W'(wr_here) - OCC_W'(rd_here);
        occupancy[s] <= occupancy[s] + OCC_W'(wr_here) - OCC_W'(pop[s] && head_valid[s]);
      end
      if (rd_en) begin
        rr_next <= rd_scale + 1'b1;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SCALES; s++) begin
      full[s] = occupancy[s] >= OCC_W'(QUEUE_DEPTH);
    end
  end

  // Read pipeline, two cycles of RAM latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch1_valid <= 1'b0;
      fetch1_scale <= '0;
      fetch2_valid <= 1'b0;
      fetch2_scale <= '0;
    end else begin
      fetch1_valid <= rd_en;
      fetch1_scale <= rd_scale;
      fetch2_valid <= fetch1_valid;
      fetch2_scale <= fetch1_scale;
    end
  end

  always_comb begin
    loading = '0;
    if (fetch1_valid) begin
      loading[fetch1_scale] = 1'b1;
    end
    if (fetch2_valid) begin
      loading[fetch2_scale] = 1'b1;
    end
  end

  assign rd_entry = adm_entry_t'(rd_data);

  // Head registers, rows moved to sequence numbers
  function automatic logic [ROWSEQ_W-1:0] to_seq(input logic [ROWSEQ_W-1:0] base,
                                                 input logic [ROW_W-1:0] row);
    return base + ROWSEQ_W'($signed(row));
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= '0;
      head <= '0;
    end else begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        if (pop[s]) begin
          head_valid[s] <= 1'b0;
        end
        if (fetch2_valid && (fetch2_scale == SCALE_W'(s))) begin
          logic [ROWSEQ_W-1:0] base;
          base = fbase[s][rd_entry.frame];
          head_valid[s] <= 1'b1;
          head[s].stream <= STREAM_W'(STREAM_ID);
          head[s].scale <= SCALE_W'(s);
          head[s].epoch <= rd_entry.epoch;
          head[s].frame <= rd_entry.frame;
          head[s].frame_num <= rd_entry.frame_num;
          head[s].x <= rd_entry.x;
          head[s].y <= rd_entry.y;
          head[s].sigma <= rd_entry.sigma;
          head[s].response <= rd_entry.response;
          head[s].lap_sign <= rd_entry.lap_sign;
          head[s].ori_top <= to_seq(base, rd_entry.ori_top);
          head[s].ori_bot <= to_seq(base, rd_entry.ori_bot);
          head[s].desc_top <= to_seq(base, rd_entry.desc_top);
          head[s].desc_bot <= to_seq(base, rd_entry.desc_bot);
        end
      end
    end
  end

endmodule
