// Record slots of the writer. Each engine writes its records into its own RAM, and a slot
// is held from its first beat until its last W beat or its drop. A complete slot keeps
// its stream, frame and epoch, and an age order against every other complete slot.
module bs_wr_slots
  import bs_pkg::*;
  import bs_wr_pkg::*;
#(
    parameter int NUM_ENGINES = 3
) (
    input logic clk,
    input logic rst_n,

    // Record beats
    input logic      [MAX_ENGINES-1:0]                 rec_valid,
    input logic      [MAX_ENGINES-1:0][    BEAT_W-1:0] rec_beat,
    input logic      [MAX_ENGINES-1:0][    SLOT_W-1:0] rec_slot,
    input rec_meta_t [MAX_ENGINES-1:0]                 rec_meta,
    input logic      [NUM_ENGINES-1:0][AXI_DATA_W-1:0] rec_data,

    // Record RAM reads
    input  logic [NUM_ENGINES-1:0]                 rd_en,
    input  logic [ RAM_ADDR_W-1:0]                 rd_addr,
    output logic [NUM_ENGINES-1:0][AXI_DATA_W-1:0] rd_data,

    // Slot release at the last W beat or at a drop
    input logic               w_release,
    input logic [GSLOT_W-1:0] w_release_slot,
    input logic               drop,
    input logic [GSLOT_W-1:0] drop_slot,

    // Picked record
    input logic                 pick_valid,
    input logic [NUM_SLOTS-1:0] pick_onehot,

    output logic      [NUM_SLOTS-1:0]                held,
    output logic      [NUM_SLOTS-1:0]                complete,
    output logic      [NUM_SLOTS-1:0]                slot_free,
    output rec_meta_t [NUM_SLOTS-1:0]                slot_meta,
    output logic      [NUM_SLOTS-1:0][NUM_SLOTS-1:0] older
);

  logic [NUM_SLOTS-1:0] completing;

  // Record RAMs, one per engine
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    bs_ram_1r1w #(
        .DEPTH (1 << RAM_ADDR_W),
        .WIDTH (AXI_DATA_W),
        .RD_LAT(2)
    ) u_ram (
        .clk    (clk),
        .wr_en  (rec_valid[e]),
        .wr_addr({rec_slot[e], rec_beat[e]}),
        .wr_data(rec_data[e]),
        .rd_en  (rd_en[e]),
        .rd_addr(rd_addr),
        .rd_data(rd_data[e])
    );
  end

  // Slot state
  always_comb begin
    for (int g = 0; g < NUM_SLOTS; g++) begin
      completing[g] = rec_valid[g/CREDITS_PER_ENGINE]
          && (32'(rec_slot[g/CREDITS_PER_ENGINE]) == g % CREDITS_PER_ENGINE)
          && (32'(rec_beat[g/CREDITS_PER_ENGINE]) == REC_BEATS - 1);
    end
  end

  always_comb begin
    slot_free = '0;
    if (w_release) begin
      slot_free[w_release_slot] = 1'b1;
    end
    if (drop) begin
      slot_free[drop_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held     <= '0;
      complete <= '0;
    end else begin
      for (int g = 0; g < NUM_SLOTS; g++) begin
        if (rec_valid[g/CREDITS_PER_ENGINE]
            && (32'(rec_slot[g/CREDITS_PER_ENGINE]) == g % CREDITS_PER_ENGINE)
            && (rec_beat[g/CREDITS_PER_ENGINE] == '0)) begin
          held[g] <= 1'b1;
        end else if (slot_free[g]) begin
          held[g] <= 1'b0;
        end

        if (completing[g]) begin
          complete[g] <= 1'b1;
        end else if (pick_valid && pick_onehot[g]) begin
          complete[g] <= 1'b0;
        end
      end
    end
  end

  // Age order: older[g][j] is set while j completed before g
  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_SLOTS; g++) begin
      if (completing[g]) begin
        slot_meta[g] <= rec_meta[g/CREDITS_PER_ENGINE];
        for (int j = 0; j < NUM_SLOTS; j++) begin
          older[g][j] <= complete[j]
              || (completing[j] && (j / CREDITS_PER_ENGINE < g / CREDITS_PER_ENGINE));
        end
      end else begin
        older[g] <= older[g] & ~completing;
      end
    end
  end

endmodule
