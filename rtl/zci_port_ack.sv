// Port RACK and WACK order

module zci_port_ack
  import zci_pkg::*;
#(
    parameter int SLOTS = 16,
    parameter bit ACKS = 1'b1,
    localparam int SW = $clog2(SLOTS)
) (
    // Ports without acknowledges pass slots straight through and leave these unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              i_clk,
    input  logic              i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              i_done,
    input  logic     [SW-1:0] i_done_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              i_ack,
    input  timeout_t          i_timeout,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              o_free,
    output logic     [SW-1:0] o_free_slot,
    output logic              o_fire
);

  localparam int CNT_W = $clog2(SLOTS + 1);

  if (ACKS) begin : g_ack
    logic             q_valid;
    // The queue checks its own bound
    /* verilator lint_off UNUSEDSIGNAL */
    logic [CNT_W-1:0] q_count;
    /* verilator lint_on UNUSEDSIGNAL */

    // Keep delivered slots in handshake order until their acknowledge
    zci_fifo #(
        .WIDTH(SW),
        .DEPTH(SLOTS)
    ) u_q (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (i_done),
        .i_data (i_done_slot),
        .i_pop  (o_free),
        .o_valid(q_valid),
        .o_data (o_free_slot),
        .o_count(q_count)
    );

    assign o_free = q_valid && i_ack;

    // Time the acknowledge of the oldest delivered slot
    zci_port_wait u_wait (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wait   (q_valid && !i_ack),
        .i_timeout(i_timeout),
        .o_fire   (o_fire)
    );
  end else begin : g_no_ack
    assign o_free = i_done;
    assign o_free_slot = i_done_slot;
    assign o_fire = 1'b0;
  end

endmodule
