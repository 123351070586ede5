// Flop cells for Verilator runs

module DFFHQx4_ASAP7_75t_R (Q, D, CLK);
  output Q;
  input D, CLK;
  reg Q;

  // Update with a nonblocking assignment, because Verilator may evaluate the
  // library's UDP flop ahead of the RTL's clocked blocks, which then sample its new value
  always @(posedge CLK) Q <= D;
endmodule
