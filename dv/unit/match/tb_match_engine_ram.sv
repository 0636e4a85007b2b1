// Behavioural table RAM of the engine testbench: one array per stream, read data two
// cycles after the read enable from an output register, held until the next read, as
// bs_ram_1r1w gives it.
module tb_match_engine_ram
  import bs_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int ADDR_W = 6
) (
    input  logic                clk,
    input  logic                rd_en,
    input  logic [STREAM_W-1:0] rd_stream,
    input  logic [  ADDR_W-1:0] rd_addr,
    output logic [   WIDTH-1:0] rd_data
);
  logic [WIDTH-1:0] mem[NUM_STREAMS][DEPTH];
  logic [WIDTH-1:0] array_q;

  always_ff @(posedge clk) begin
    if (rd_en) begin
      if (32'(rd_stream) >= NUM_STREAMS || 32'(rd_addr) >= DEPTH) begin
        $error("table read out of range: stream %0d address %0d", rd_stream, rd_addr);
        array_q <= 'x;
      end else begin
        array_q <= mem[rd_stream][rd_addr];
      end
    end
    rd_data <= array_q;
  end

  function automatic void write(input int stream, input int addr, input logic [WIDTH-1:0] data);
    mem[stream][addr] = data;
  endfunction

  function automatic logic [WIDTH-1:0] peek(input int stream, input int addr);
    return mem[stream][addr];
  endfunction

  // Contents survive reset, so every word starts as noise
  function automatic void scramble();
    logic [WIDTH+31:0] noise;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int a = 0; a < DEPTH; a++) begin
        for (int b = 0; b < WIDTH; b += 32) noise[b+:32] = $urandom();
        mem[s][a] = noise[WIDTH-1:0];
      end
    end
  endfunction
endmodule
