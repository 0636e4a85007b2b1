// Flop of the ASAP7 netlists for Verilator, which cannot read the UDP tables of the
// platform's sequential cell models. The platform's dff.v has only the DFFHQN cells.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @(posedge CLK) Q <= D;
endmodule
