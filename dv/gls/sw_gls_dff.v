// Flop cell for Verilator, which reads no sequential UDP, and for the reset test's runs from a
// known state

module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D;
  input CLK;

`ifdef SW_FLOP_INIT
  initial Q = `SW_FLOP_INIT;
`endif

  always @(posedge CLK) Q <= D;
endmodule
