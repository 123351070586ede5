// Port read barriers and DVM messages

module zci_port_dvm
  import zci_pkg::*;
#(
    parameter  int SLOTS = ACE_RD_SLOTS + DVM_CPL_SLOTS,
    parameter  int DEPTH = ACE_RD_SLOTS,
    parameter  bit DVM   = 1'b1,
    localparam int SW    = $clog2(SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_quar,

    // Without DVM the barrier count and the message inputs go unread
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic i_bar_push,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic i_bar_head,
    input  logic i_fabric_idle,
    output logic o_bar_ready,
    input  logic i_bar_done,
    output logic o_bar_pop,

    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               i_push,
    input  logic  [    SW-1:0] i_push_slot,
    output logic  [    SW-1:0] o_head_slot,
    input  addr_t              i_head_addr,
    input  logic  [PROT_W-1:0] i_head_prot,

    output logic     o_dvm_valid,
    output dvm_req_t o_dvm,
    input  logic     i_dvm_ready,
    input  logic     i_dvm_done,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [SLOTS-1:0] o_done_set
);

  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int PEND_W = $clog2(SLOTS + 1);
  localparam logic [SLOTS-1:0] ONE = {{(SLOTS - 1) {1'b0}}, 1'b1};

  // Barrier at the head of the presentation order
  // The level is registered, and drops in the cycle after the done pulse
  // because the pop of that cycle clears it.
  logic bar_ready_r;

  assign o_bar_pop = i_bar_head && (i_bar_done || i_quar);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bar_ready_r <= 1'b0;
    else bar_ready_r <= i_bar_head && i_fabric_idle && !i_quar && !o_bar_pop;
  end

  assign o_bar_ready = bar_ready_r;

  // DVM messages, ACE ports only
  if (DVM) begin : g_dvm
    // Count pending barrier halves
    logic [PEND_W-1:0] bar_pend_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) bar_pend_r <= '0;
      else bar_pend_r <= bar_pend_r + PEND_W'(i_bar_push) - PEND_W'(o_bar_pop);
    end

    // Queue DVM messages in acceptance order
    // Each entry counts the barrier halves still ahead of it. Barriers complete
    // in order, so every completion steps down each count that is not zero.
    logic [    SW-1:0] queue_slot_r   [DEPTH];
    logic [    SW-1:0] queue_slot_nxt [DEPTH];
    logic [PEND_W-1:0] queue_ahead_r  [DEPTH];
    logic [PEND_W-1:0] queue_ahead_nxt[DEPTH];
    logic [ CNT_W-1:0] queue_count_r;
    logic [ CNT_W-1:0] queue_fill;
    logic              queue_valid;
    logic              queue_pop;
    logic              held;

    always_comb begin
      queue_fill = queue_pop ? queue_count_r - CNT_W'(1) : queue_count_r;
      for (int i = 0; i < DEPTH; i++) begin
        logic [PEND_W-1:0] ahead;
        if (queue_pop && i < DEPTH - 1) begin
          queue_slot_nxt[i] = queue_slot_r[i+1];
          ahead = queue_ahead_r[i+1];
        end else begin
          queue_slot_nxt[i] = queue_slot_r[i];
          ahead = queue_ahead_r[i];
        end
        queue_ahead_nxt[i] = ahead - PEND_W'(o_bar_pop && ahead != '0);
        if (i_push && CNT_W'(i) == queue_fill) begin
          queue_slot_nxt[i]  = i_push_slot;
          queue_ahead_nxt[i] = bar_pend_r - PEND_W'(o_bar_pop);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) queue_count_r <= '0;
      else queue_count_r <= queue_fill + CNT_W'(i_push);
    end

    always_ff @(posedge i_clk) begin
      for (int i = 0; i < DEPTH; i++) begin
        queue_slot_r[i]  <= queue_slot_nxt[i];
        queue_ahead_r[i] <= queue_ahead_nxt[i];
      end
    end

    assign queue_valid = queue_count_r != '0;
    assign o_head_slot = queue_slot_r[0];

    // Request state
    logic                  first_valid_r;
    logic     [    SW-1:0] first_slot_r;
    addr_t                 first_addr_r;
    logic     [PROT_W-1:0] first_prot_r;
    logic                  req_valid_r;
    dvm_req_t              req_r;
    logic                  open_r;
    logic     [    SW-1:0] slot_a_r;
    logic     [    SW-1:0] slot_b_r;
    logic                  busy;
    logic                  take;
    logic                  take_first;
    logic                  issue;

    // Hold a message behind the barriers taken before it
    // A second part follows its first part at once, because a barrier taken
    // between the two parts may be waiting on reads that wait for the message.
    assign held = queue_ahead_r[0] != '0 && !first_valid_r;

    // Take the next message once no request is valid or open
    // A first part is parked until the port's next DVM message arrives as its
    // second part. Reads are not held by it, because the queue sits beside the
    // presentation order.
    assign busy = req_valid_r || open_r;
    assign take = queue_valid && (i_quar || (!busy && !held));
    assign take_first = take && !i_quar && !first_valid_r && i_head_addr[DVM_TWO_PART_BIT];
    assign issue = take && !i_quar && !take_first;
    assign queue_pop = take;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        first_valid_r <= 1'b0;
        req_valid_r   <= 1'b0;
        open_r        <= 1'b0;
      end else begin
        if (i_quar) first_valid_r <= 1'b0;
        else if (take_first) first_valid_r <= 1'b1;
        else if (issue) first_valid_r <= 1'b0;

        if (i_quar) req_valid_r <= 1'b0;
        else if (issue) req_valid_r <= 1'b1;
        else if (i_dvm_ready) req_valid_r <= 1'b0;

        if (i_quar || i_dvm_done) open_r <= 1'b0;
        else if (req_valid_r && i_dvm_ready) open_r <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (take_first) begin
        first_slot_r <= o_head_slot;
        first_addr_r <= i_head_addr;
        first_prot_r <= i_head_prot;
      end
      if (issue) begin
        if (first_valid_r) begin
          req_r.addr     <= first_addr_r;
          req_r.addr2    <= i_head_addr;
          req_r.two_part <= 1'b1;
          req_r.prot     <= first_prot_r;
          slot_a_r       <= first_slot_r;
        end else begin
          req_r.addr     <= i_head_addr;
          req_r.addr2    <= '0;
          req_r.two_part <= 1'b0;
          req_r.prot     <= i_head_prot;
          slot_a_r       <= o_head_slot;
        end
        slot_b_r <= o_head_slot;
      end
    end

    assign o_dvm_valid = req_valid_r;
    assign o_dvm = req_r;

    // Complete slots on the done pulse, or at once under quarantine
    always_comb begin
      o_done_set = '0;
      if ((i_dvm_done && open_r) || (i_quar && busy)) begin
        o_done_set = o_done_set | (ONE << slot_a_r);
        if (req_r.two_part) o_done_set = o_done_set | (ONE << slot_b_r);
      end
      if (i_quar && first_valid_r) o_done_set = o_done_set | (ONE << first_slot_r);
      if (i_quar && queue_valid) o_done_set = o_done_set | (ONE << o_head_slot);
    end

`ifndef SYNTHESIS
    a_dvm_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_dvm_valid && !i_dvm_ready && !i_quar |=> o_dvm_valid && $stable(
        o_dvm
    ));
    a_dvm_done_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dvm_done |-> open_r || i_quar);
    a_one_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(req_valid_r && open_r));
    a_bar_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     bar_pend_r <= PEND_W'(SLOTS) && !(o_bar_pop && bar_pend_r == '0));
    a_queue_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     queue_count_r <= CNT_W'(DEPTH) && !(i_push && !queue_pop &&
                                                        queue_count_r == CNT_W'(DEPTH)));
    a_queue_pop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_pop |-> queue_valid);
    a_second_part_distinct :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     issue && first_valid_r |-> o_head_slot != first_slot_r);
`endif
  end else begin : g_no_dvm
    assign o_head_slot = '0;
    assign o_dvm_valid = 1'b0;
    assign o_dvm       = '0;
    assign o_done_set  = '0;
  end

`ifndef SYNTHESIS
  a_bar_done_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_bar_done && !i_quar |-> i_bar_head && bar_ready_r);
  a_bar_ready_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bar_done |=> !o_bar_ready);
`endif

endmodule
