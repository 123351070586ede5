// Port RACK and WACK order

module zci_port_ack
  import zci_pkg::*;
#(
    parameter int SLOTS = 16,
    parameter bit ACKS = 1'b1,
    parameter bit RETIRE = 1'b0,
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
    input  logic              i_flush = 1'b0,
    input  logic              i_owe = 1'b0,
    input  logic              i_late_room,
    input  logic              i_fire_room,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              o_free,
    output logic     [SW-1:0] o_free_slot,
    output logic              o_fire,
    output logic              o_late
);

  localparam int CNT_W = $clog2(SLOTS + 1);
  localparam int OWED_W = CNT_W + 1;
  localparam logic [OWED_W-1:0] OWED_MAX = '1;

  if (ACKS) begin : g_ack
    logic              q_valid;
    logic              retired_r;
    logic [OWED_W-1:0] owed_r;
    logic [OWED_W-1:0] owed_nxt;
    logic              ack_late;
    logic              ack_take;
    logic [OWED_W-1:0] unlogged_r;
    logic [OWED_W-1:0] unlogged_nxt;
    logic              late_send_r;
    logic              late_send_nxt;
    logic              wait_fire;
    logic              due_r;
    logic              fire_room_r;
    // The queue checks its own bound
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ CNT_W-1:0] q_count;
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

    // Absorb the acknowledges still owed by slots retired at their timeout.
    // The master acknowledges in handshake order, so the next ones it sends
    // belong to those slots and never to a slot delivered after them.
    assign ack_late = i_ack && owed_r != '0 && !(RETIRE && i_flush);
    assign ack_take = i_ack && !ack_late;

    // A timed-out or flushed slot frees as if acknowledged, so its tracker retires
    assign o_free   = q_valid && (ack_take || (RETIRE && (o_fire || i_flush)));

    // Count owed acknowledges, and forget them while the port is flushed,
    // because the master is reset before its quarantine is released. A
    // response held through a flush and taken after it owes one more.
    // A late acknowledge moves from the owed count to the unlogged count until
    // its fault queue takes the event. Both together hold at OWED_MAX, so no
    // absorbed acknowledge loses its event, and a flush keeps unlogged events.
    logic [OWED_W:0] owed_sum;
    logic [OWED_W:0] owed_cap;

    always_comb begin
      unlogged_nxt = unlogged_r + OWED_W'(ack_late) - OWED_W'(late_send_r);
      late_send_nxt = unlogged_nxt != '0 && i_late_room;

      owed_sum = {1'b0, owed_r} + (OWED_W + 1)'(RETIRE && o_fire) + (OWED_W + 1)'(RETIRE && i_owe) -
          (OWED_W + 1)'(ack_late);
      owed_cap = (OWED_W + 1)'(OWED_MAX) - (OWED_W + 1)'(unlogged_nxt);
      owed_nxt = owed_sum > owed_cap ? owed_cap[OWED_W-1:0] : owed_sum[OWED_W-1:0];
      if (RETIRE && i_flush) owed_nxt = '0;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        owed_r      <= '0;
        unlogged_r  <= '0;
        late_send_r <= 1'b0;
      end else begin
        owed_r      <= owed_nxt;
        unlogged_r  <= unlogged_nxt;
        late_send_r <= late_send_nxt;
      end
    end

    assign o_late = late_send_r;

    // Time the acknowledge of the oldest delivered slot. A gap cycle after a
    // retirement restarts the timer for the next slot, and so does a late
    // acknowledge, which keeps a timeout and a late event out of one cycle.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) retired_r <= 1'b0;
      else retired_r <= RETIRE && o_fire;
    end

    zci_port_wait u_wait (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wait   (q_valid && !i_ack && !retired_r && !(RETIRE && i_flush)),
        .i_timeout(i_timeout),
        .o_fire   (wait_fire)
    );

    // Hold a timeout until its fault queue has room, because its event names
    // the slot and cannot be counted. An acknowledge that arrives meanwhile is
    // taken for the slot, and a late one leaves the timeout due. The room is
    // registered, because the event enters the queue in the cycle of the fire.
    assign o_fire = (wait_fire || due_r) && fire_room_r && !i_ack && !(RETIRE && i_flush);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        due_r       <= 1'b0;
        fire_room_r <= 1'b0;
      end else begin
        due_r       <= (wait_fire || due_r) && !o_fire && !ack_take && !(RETIRE && i_flush);
        fire_room_r <= i_fire_room;
      end
    end

`ifndef SYNTHESIS
    a_late_not_fire :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ack_late && o_fire));
    a_owed_only_retire :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) RETIRE || owed_r == '0);
    a_late_no_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_late |-> !o_free);
    a_late_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (OWED_W + 1)'(owed_r) + (OWED_W + 1)'(unlogged_r) <= (OWED_W + 1)'(OWED_MAX));
    a_due_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) due_r |-> q_valid);
    a_late_sent_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_late |-> unlogged_r != '0);
`endif
  end else begin : g_no_ack
    assign o_free = i_done;
    assign o_free_slot = i_done_slot;
    assign o_fire = 1'b0;
    assign o_late = 1'b0;
  end

endmodule
