// RTL around gate flops

module zci_gate_probe (
    input logic clk,
    input logic rst_n
);
  logic [3:0] count_r;
  logic [3:0] gate_q;
  logic [3:0] sampled_r;

  // Count in RTL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + 4'd1;
    end
  end

  zci_gate_probe_cells u_cells (
      .clk(clk),
      .d  (count_r),
      .q  (gate_q)
  );

  // Sample the gate flops in RTL
  always_ff @(posedge clk) begin
    sampled_r <= gate_q;
  end
endmodule
