// Round-robin picker

module zci_rr_pick
  import zci_pkg::*;
#(
    parameter int N = 16
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic [N-1:0] i_req,
    input  logic         i_advance,
    output logic [N-1:0] o_grant
);

  localparam logic [N-1:0] ONE = 1;

  logic [N-1:0] mask_r;
  logic [N-1:0] mask_nxt;
  logic [N-1:0] masked;
  logic [N-1:0] first_masked;
  logic [N-1:0] first_any;

  // Find the first request at or above the pointer, else the first at all
  assign masked = i_req & mask_r;

  always_comb begin
    first_masked = '0;
    first_any    = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (masked[i]) first_masked = ONE << i;
      if (i_req[i]) first_any = ONE << i;
    end
  end

  assign o_grant = (|masked) ? first_masked : first_any;

  // Move the pointer just past the grant
  always_comb begin
    mask_nxt = mask_r;
    if (i_advance && |o_grant) begin
      mask_nxt[0] = 1'b0;
      for (int i = 1; i < N; i++) mask_nxt[i] = mask_nxt[i-1] | o_grant[i-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mask_r <= '1;
    else mask_r <= mask_nxt;
  end

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
  a_grant_when_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_req |-> |o_grant);
`endif

endmodule
