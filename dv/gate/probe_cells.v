// Gate flops with one output bit buffered from another

module zci_gate_probe_cells(clk, d, q);
  input clk;
  wire clk;
  input [3:0] d;
  wire [3:0] d;
  output [3:0] q;
  wire [3:0] q;
  DFFHQx4_ASAP7_75t_R u_ff0 (
    .CLK(clk),
    .D(d[0]),
    .Q(q[0])
  );
  DFFHQx4_ASAP7_75t_R u_ff2 (
    .CLK(clk),
    .D(d[2]),
    .Q(q[2])
  );
  DFFHQx4_ASAP7_75t_R u_ff3 (
    .CLK(clk),
    .D(d[3]),
    .Q(q[3])
  );
  BUFx2_ASAP7_75t_R u_buf (
    .A(q[0]),
    .Y(q[1])
  );
endmodule
