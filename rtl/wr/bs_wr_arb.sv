// Pick of the next record to issue. Streams take turns by weighted round robin, a turn
// lasting up to the stream's weight in records, and within a stream the oldest complete
// record goes first. A stream's record waits until the ring and the matcher both have room
// for it, unless HALT or a bus error halt lets it through to be dropped. A stream has at
// most one record in the issue path, and waits two more cycles after issuing one.
module bs_wr_arb
  import bs_pkg::*;
  import bs_wr_pkg::*;
#(
    parameter int NUM_STREAMS = 4
) (
    input logic clk,
    input logic rst_n,

    // Complete records
    input logic      [NUM_SLOTS-1:0]                complete,
    input rec_meta_t [NUM_SLOTS-1:0]                slot_meta,
    input logic      [NUM_SLOTS-1:0][NUM_SLOTS-1:0] older,

    // Streams
    input logic [MAX_STREAMS-1:0][WEIGHT_W-1:0] weight,
    input logic [MAX_STREAMS-1:0]               room,
    input logic [MAX_STREAMS-1:0]               halted,
    input logic                                 halt,
    input logic [MAX_STREAMS-1:0]               ring_issue,

    // Issue path
    input logic                advance,
    input logic                done,
    input logic [STREAM_W-1:0] done_stream,

    output logic [MAX_STREAMS-1:0][NUM_SLOTS-1:0] candidate,
    output logic                                  pick_valid,
    output logic [   STREAM_W-1:0]                pick_stream,
    output logic [  NUM_SLOTS-1:0]                pick_onehot,
    output logic [    GSLOT_W-1:0]                pick_slot,
    output logic [MAX_STREAMS-1:0]                in_issue
);

  logic [MAX_STREAMS-1:0][NUM_SLOTS-1:0] oldest;
  logic [MAX_STREAMS-1:0]                available;
  logic [MAX_STREAMS-1:0]                eligible;
  logic [MAX_STREAMS-1:0][          1:0] settle;
  logic [   STREAM_W-1:0]                turn;
  logic [   WEIGHT_W-1:0]                turn_used;
  logic [   WEIGHT_W-1:0]                turn_weight;
  logic                                  stay;
  logic [     STREAM_W:0]                next;

  // Oldest complete record of each stream
  always_comb begin
    for (int k = 0; k < MAX_STREAMS; k++) begin
      for (int g = 0; g < NUM_SLOTS; g++) begin
        candidate[k][g] = complete[g] && (32'(slot_meta[g].stream) == k);
      end
      for (int g = 0; g < NUM_SLOTS; g++) begin
        oldest[k][g] = candidate[k][g] && ((older[g] & candidate[k]) == '0);
      end
      available[k] = (candidate[k] != '0) && (room[k] || halt || halted[k]);
      eligible[k]  = available[k] && !in_issue[k] && (settle[k] == '0);
    end
  end

  // Weighted round robin between streams
  assign turn_weight = (weight[turn] == '0) ? WEIGHT_W'(1) : weight[turn];
  assign stay = available[turn] && (turn_used < turn_weight);

  always_comb begin
    pick_stream = turn;
    pick_valid  = 1'b0;
    next        = '0;
    if (stay) begin
      pick_valid = advance && eligible[turn];
    end else begin
      for (int i = NUM_STREAMS; i >= 1; i--) begin
        next = (STREAM_W + 1)'(turn) + (STREAM_W + 1)'(i);
        if (32'(next) >= NUM_STREAMS) begin
          next = next - (STREAM_W + 1)'(NUM_STREAMS);
        end
        if (eligible[next[STREAM_W-1:0]]) begin
          pick_stream = next[STREAM_W-1:0];
          pick_valid  = advance;
        end
      end
    end
  end

  always_comb begin
    pick_onehot = oldest[pick_stream];
    pick_slot   = '0;
    for (int g = 0; g < NUM_SLOTS; g++) begin
      if (pick_onehot[g]) begin
        pick_slot = GSLOT_W'(g);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn      <= '0;
      turn_used <= '0;
    end else if (pick_valid) begin
      turn      <= pick_stream;
      turn_used <= stay ? turn_used + 1'b1 : WEIGHT_W'(1);
    end
  end

  // One record per stream in the issue path, and two more cycles for its room to settle.
  // The matcher counts an issue pulse in its room from the third cycle after it at the
  // latest, and the settle count keeps the stream's next pick from coming sooner.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_issue <= '0;
      settle   <= '0;
    end else begin
      for (int k = 0; k < MAX_STREAMS; k++) begin
        if (pick_valid && (32'(pick_stream) == k)) begin
          in_issue[k] <= 1'b1;
        end else if (done && (32'(done_stream) == k)) begin
          in_issue[k] <= 1'b0;
        end
        if (ring_issue[k]) begin
          settle[k] <= 2'd2;
        end else if (settle[k] != '0) begin
          settle[k] <= settle[k] - 1'b1;
        end
      end
    end
  end

endmodule
