// Port wait timer

module zci_port_wait
  import zci_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_wait,
    input  timeout_t i_timeout,
    output logic     o_fire
);

  timeout_t count_r;
  logic     fired_r;

  // Fire once when a wait reaches the limit, and never when the limit is zero
  assign o_fire = i_wait && !fired_r && i_timeout != '0 && count_r + timeout_t'(1) == i_timeout;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      fired_r <= 1'b0;
    end else if (!i_wait) begin
      count_r <= '0;
      fired_r <= 1'b0;
    end else if (!fired_r) begin
      count_r <= count_r + timeout_t'(1);
      fired_r <= o_fire;
    end
  end

`ifndef SYNTHESIS
  a_fire_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fire |=> !o_fire);
`endif

endmodule
