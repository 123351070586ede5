// Port barrier pairing

module zci_port_bar
  import zci_pkg::*;
#(
    parameter int PORT = 0,
    parameter int ID_BITS = ACE_ID_W,
    parameter int DEPTH = 4,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_quar,
    input timeout_t i_timeout,

    // Halves taken, per channel (0 read, 1 write)
    input  logic [1:0]              i_take,
    input  logic [1:0][ID_BITS-1:0] i_take_id,
    input  logic [1:0]              i_take_sync,
    input  logic [1:0]              i_take_fail,
    output logic [1:0]              o_room,

    // A request is offered or waits in the channel's input register
    input logic [1:0] i_busy,

    // Each channel's oldest good half has every earlier request complete
    input  logic [1:0]             i_side_ready,
    output logic [1:0]             o_side_done,
    output logic [1:0][RESP_W-1:0] o_side_resp,

    output logic o_pair_ready,
    input  logic i_pair_done,

    output logic [1:0] o_flt_valid,
    output flt_t [1:0] o_flt,
    input  logic [1:0] i_flt_room
);

  // Queued halves, in the order each channel took them
  logic     [1:0][  DEPTH-1:0][ID_BITS-1:0] id_r;
  logic     [1:0][  DEPTH-1:0]              sync_r;
  logic     [1:0][  DEPTH-1:0]              fail_r;
  logic     [1:0][  DEPTH-1:0]              judged_r;
  logic     [1:0][  DEPTH-1:0]              err_r;
  logic     [1:0][  PTR_W-1:0]              head_r;
  logic     [1:0][  PTR_W-1:0]              pair_r;
  logic     [1:0][  PTR_W-1:0]              tail_r;
  logic     [1:0][  CNT_W-1:0]              count_r;
  logic     [1:0][  CNT_W-1:0]              open_r;
  logic     [1:0]                           room_r;

  logic     [1:0]                           has_head;
  logic     [1:0]                           has_open;
  logic     [1:0]                           head_fail;
  logic     [1:0]                           head_judged;
  logic     [1:0]                           head_err;
  logic     [1:0]                           head_good;
  logic     [1:0][ID_BITS-1:0]              open_id;
  logic     [1:0]                           open_sync;
  logic     [1:0]                           open_fail;
  logic     [1:0]                           pop;
  logic     [1:0]                           judge;
  logic     [1:0]                           judge_err;
  logic     [1:0]                           fault;
  logic                                     both_open;
  logic                                     lone;
  logic                                     match;
  logic                                     pause;
  logic                                     expired;
  timeout_t                                 wait_r;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      has_head[c]    = count_r[c] != '0;
      has_open[c]    = open_r[c] != '0;
      head_fail[c]   = fail_r[c][head_r[c]];
      head_judged[c] = has_head[c] && judged_r[c][head_r[c]];
      head_err[c]    = err_r[c][head_r[c]];
      head_good[c]   = head_judged[c] && !head_fail[c] && !head_err[c];
      open_id[c]     = id_r[c][pair_r[c]];
      open_sync[c]   = sync_r[c][pair_r[c]];
      open_fail[c]   = fail_r[c][pair_r[c]];
    end
  end

  // Pair the oldest unjudged halves of the two channels
  // Halves of a pair must agree in ID and barrier type. Two that differ are
  // both answered as a protocol fault, as is a half left alone past the timeout.
  assign both_open = has_open[0] && has_open[1];
  assign lone = has_open[0] != has_open[1];
  assign match = open_id[0] == open_id[1] && open_sync[0] == open_sync[1];

  // The lone half expires once the count has reached the timeout, so the busy
  // inputs, which come from the port's pins, reach only the count.
  assign pause = has_open[0] ? i_busy[1] : i_busy[0];
  assign expired = lone && i_timeout != '0 && wait_r >= i_timeout;

  always_comb begin
    judge     = '0;
    judge_err = '0;
    fault     = '0;
    if (!i_quar && both_open && match) begin
      judge     = 2'b11;
      judge_err = {2{open_fail[0] || open_fail[1]}};
    end else if (!i_quar && both_open && (room_r | open_fail) == 2'b11) begin
      judge     = 2'b11;
      judge_err = 2'b11;
      fault     = ~open_fail;
    end else if (!i_quar && expired) begin
      for (int c = 0; c < 2; c++) begin
        if (has_open[c] && (room_r[c] || open_fail[c])) begin
          judge[c]     = 1'b1;
          judge_err[c] = 1'b1;
          fault[c]     = !open_fail[c];
        end
      end
    end
  end

  // Time the lone half while the other channel has nothing to take
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wait_r <= '0;
    else if (!lone || |judge || i_quar) wait_r <= '0;
    else if (!pause && !expired) wait_r <= wait_r + timeout_t'(1);
  end

  // Retire judged heads
  // A failed half was answered when it was taken. A good half of a failed pair
  // is answered with the error once its own channel is ready, and a good pair
  // waits for the barrier unit.
  // The ready leaves i_quar out, so no path runs from the port's inputs to its
  // outputs. It falls in the cycle after the quarantine empties the queues,
  // and a done pulse for it arrives in quarantine, where every pop ignores it.
  assign o_pair_ready = head_good[0] && head_good[1] && i_side_ready[0] && i_side_ready[1];

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      pop[c] = 1'b0;
      o_side_done[c] = 1'b0;
      o_side_resp[c] = RESP_OKAY;
      if (!i_quar && head_judged[c] && head_fail[c]) begin
        pop[c] = 1'b1;
      end else if (!i_quar && head_judged[c] && head_err[c] && i_side_ready[c]) begin
        pop[c] = 1'b1;
        o_side_done[c] = 1'b1;
        o_side_resp[c] = RESP_DECERR;
      end else if (!i_quar && head_good[c] && i_pair_done) begin
        pop[c] = 1'b1;
        o_side_done[c] = 1'b1;
      end
    end
  end

  // Keep room for the next half, since the half after a handshake is not known
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      o_room[c] = count_r[c] + CNT_W'(i_take[c]) - CNT_W'(pop[c]) < CNT_W'(DEPTH);
    end
  end

  // Update the queues; quarantine drops every half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      pair_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
      open_r  <= '0;
      room_r  <= '0;
    end else begin
      room_r <= i_flt_room;
      for (int c = 0; c < 2; c++) begin
        if (i_quar) begin
          head_r[c]  <= '0;
          pair_r[c]  <= '0;
          tail_r[c]  <= '0;
          count_r[c] <= '0;
          open_r[c]  <= '0;
        end else begin
          head_r[c]  <= head_r[c] + PTR_W'(pop[c]);
          pair_r[c]  <= pair_r[c] + PTR_W'(judge[c]);
          tail_r[c]  <= tail_r[c] + PTR_W'(i_take[c]);
          count_r[c] <= count_r[c] + CNT_W'(i_take[c]) - CNT_W'(pop[c]);
          open_r[c]  <= open_r[c] + CNT_W'(i_take[c]) - CNT_W'(judge[c]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_r   <= '0;
      judged_r <= '0;
      err_r    <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (i_take[c]) begin
          fail_r[c][tail_r[c]]   <= i_take_fail[c];
          judged_r[c][tail_r[c]] <= 1'b0;
        end
        if (judge[c]) begin
          judged_r[c][pair_r[c]] <= 1'b1;
          err_r[c][pair_r[c]]    <= judge_err[c];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 2; c++) begin
      if (i_take[c]) begin
        id_r[c][tail_r[c]]   <= i_take_id[c];
        sync_r[c][tail_r[c]] <= i_take_sync[c];
      end
    end
  end

  // Log each good half answered as a protocol fault
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      o_flt_valid[c] = fault[c];
      o_flt[c].code  = SYN_BAR_PROTOCOL;
      o_flt[c].port  = port_t'(PORT);
      o_flt[c].id    = id_t'(open_id[c]);
      o_flt[c].addr  = '0;
      o_flt[c].chan  = c == 0 ? CHAN_AR : CHAN_AW;
    end
  end

`ifndef SYNTHESIS
  a_take_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_take[0] && !pop[0] |-> count_r[0] < CNT_W'(DEPTH));
  a_take_room_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_take[1] && !pop[1] |-> count_r[1] < CNT_W'(DEPTH));
  a_open_in_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   open_r[0] <= count_r[0] && open_r[1] <= count_r[1]);
  a_pair_heads_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_pair_ready |-> id_r[0][head_r[0]] == id_r[1][head_r[1]] &&
                   sync_r[0][head_r[0]] == sync_r[1][head_r[1]]);
  a_done_after_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_pair_done && !i_quar |-> head_good[0] && head_good[1]);
  a_fault_logged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_flt_valid & ~room_r) == '0);
  a_wait_paused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   lone && pause && judge == '0 && !i_quar |=> wait_r == $past(
      wait_r
  ));
`endif

endmodule
