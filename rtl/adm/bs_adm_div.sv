// Bit-serial restoring divider for configuration-time quotients, one quotient bit per cycle.
module bs_adm_div #(
    parameter  int NUM_W   = 17,
    parameter  int DEN_W   = 9,
    localparam int COUNT_W = $clog2(NUM_W + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             start,
    input  logic [NUM_W-1:0] numerator,
    input  logic [DEN_W-1:0] denominator,
    output logic             busy,
    output logic [NUM_W-1:0] quotient,
    output logic [DEN_W-1:0] remainder
);

  logic [DEN_W-1:0] partial;
  logic [DEN_W:0] shifted;
  logic [DEN_W+1:0] trial;
  logic [NUM_W-1:0] bits_left;
  logic [COUNT_W-1:0] steps;
  logic [DEN_W-1:0] den_q;

  assign shifted = {partial, bits_left[NUM_W-1]};
  assign trial   = {1'b0, shifted} - {2'b0, den_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      steps <= '0;
      partial <= '0;
      bits_left <= '0;
      quotient <= '0;
      den_q <= '0;
    end else if (start) begin
      busy <= 1'b1;
      steps <= COUNT_W'(NUM_W);
      partial <= '0;
      bits_left <= numerator;
      quotient <= '0;
      den_q <= denominator;
    end else if (busy) begin
      bits_left <= {bits_left[NUM_W-2:0], 1'b0};
      if (!trial[DEN_W+1]) begin
        partial  <= trial[DEN_W-1:0];
        quotient <= {quotient[NUM_W-2:0], 1'b1};
      end else begin
        partial  <= shifted[DEN_W-1:0];
        quotient <= {quotient[NUM_W-2:0], 1'b0};
      end
      steps <= steps - 1'b1;
      if (steps == COUNT_W'(1)) begin
        busy <= 1'b0;
      end
    end
  end

  assign remainder = partial;

endmodule
