// =============================================================================
// gls_held_dff.v : gate-level stand-ins for named datapath flops
// =============================================================================

// A flop of the list in gls.py starts at a random value and keeps it while its
// design is in reset, as a datapath word that reset does not write would in
// silicon. Outside reset it takes D like the cell it replaces.
module gls_held_dff (
    output Q,
    input  D,
    input  CLK,
    input  RST_N
);
  reg state = $random;

  always @(posedge CLK) if (RST_N === 1'b1) state <= D;

  assign Q = state;
endmodule

module gls_held_dffn (
    output QN,
    input  D,
    input  CLK,
    input  RST_N
);
  reg state = $random;

  always @(posedge CLK) if (RST_N === 1'b1) state <= D;

  assign QN = ~state;
endmodule
