// Port fault event merge

module zci_port_flt
  import zci_pkg::*;
#(
    parameter int SRCS = 6
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic [SRCS-1:0] i_valid,
    input  flt_t [SRCS-1:0] i_flt,
    output logic [SRCS-1:0] o_room,
    output logic            o_flt_valid,
    output flt_t            o_flt
);

  localparam int DEPTH = 2;
  localparam int CNT_W = $clog2(DEPTH + 1);

  logic [SRCS-1:0]            q_valid;
  logic [SRCS-1:0]            q_push;
  logic [SRCS-1:0]            grant;
  flt_t [SRCS-1:0]            q_head;
  logic [SRCS-1:0][CNT_W-1:0] q_count;
  logic                       out_valid_r;
  flt_t                       out_r;
  flt_t                       pick;

  // Queue each source on its own. A checker source holds off new requests
  // while its queue is full, so no checker event is lost.
  for (genvar i = 0; i < SRCS; i++) begin : g_src
    assign q_push[i] = i_valid[i] && (q_count[i] < CNT_W'(DEPTH) || grant[i]);

    zci_fifo #(
        .WIDTH($bits(flt_t)),
        .DEPTH(DEPTH)
    ) u_q (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (q_push[i]),
        .i_data (i_flt[i]),
        .i_pop  (grant[i]),
        .o_valid(q_valid[i]),
        .o_data (q_head[i]),
        .o_count(q_count[i])
    );

    assign o_room[i] = q_count[i] + CNT_W'(q_push[i]) - CNT_W'(grant[i]) < CNT_W'(DEPTH);
  end

  // Send one event per cycle
  zci_rr_pick #(
      .N(SRCS)
  ) u_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (q_valid),
      .i_advance(1'b1),
      .o_grant  (grant)
  );

  always_comb begin
    pick = '0;
    for (int i = 0; i < SRCS; i++) begin
      if (grant[i]) pick = pick | q_head[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= 1'b0;
    else out_valid_r <= |q_valid;
  end

  always_ff @(posedge i_clk) begin
    out_r <= pick;
  end

  assign o_flt_valid = out_valid_r;
  assign o_flt = out_r;

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flt_valid |-> o_flt.code != SYN_NONE);
`endif

endmodule
