// Port slot table with same-ID ordering

module zci_slot_table
  import zci_pkg::*;
#(
    parameter int SLOTS = 16,
    parameter int ID_BITS = ACE_ID_W,
    parameter bit AGE = 1'b0,
    parameter bit EARLY = 1'b0,
    parameter bit ORDER = 1'b1,
    localparam int SW = $clog2(SLOTS)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_alloc,
    input  logic [ID_BITS-1:0]            i_alloc_id,
    input  logic                          i_alloc_done,
    output logic                          o_free_valid,
    output logic [     SW-1:0]            o_free_slot,
    output logic                          o_free_next,
    output logic [  SLOTS-1:0]            o_alloc_match,
    input  logic [ID_BITS-1:0]            i_query_id,
    output logic [  SLOTS-1:0]            o_query_match,
    input  logic [  SLOTS-1:0]            i_done_set,
    output logic                          o_pick_valid,
    output logic [     SW-1:0]            o_pick_slot,
    input  logic                          i_pick_take,
    output logic                          o_fast_valid,
    output logic [     SW-1:0]            o_fast_slot,
    input  logic                          i_fast_take,
    input  logic                          i_release,
    input  logic [     SW-1:0]            i_release_slot,
    input  logic                          i_free,
    input  logic [     SW-1:0]            i_free_slot,
    output logic [  SLOTS-1:0]            o_busy,
    output logic [  SLOTS-1:0][SLOTS-1:0] o_older
);

  logic [  SLOTS-1:0] busy_r;
  logic [  SLOTS-1:0] busy_nxt;
  logic [  SLOTS-1:0] tail_r;
  logic [  SLOTS-1:0] tail_nxt;
  logic [  SLOTS-1:0] wait_r;
  logic [  SLOTS-1:0] wait_nxt;
  logic [  SLOTS-1:0] done_r;
  logic [  SLOTS-1:0] done_nxt;
  logic [  SLOTS-1:0] picked_r;
  logic [  SLOTS-1:0] picked_nxt;
  logic [  SLOTS-1:0] released_r;
  logic [  SLOTS-1:0] released_nxt;
  logic [ID_BITS-1:0] id_r         [SLOTS];
  logic [     SW-1:0] prev_r       [SLOTS];
  logic [  SLOTS-1:0] alloc_vec;
  logic [  SLOTS-1:0] release_vec;
  logic [  SLOTS-1:0] free_vec;
  logic [  SLOTS-1:0] tail_match;
  logic [  SLOTS-1:0] eligible;
  logic [  SLOTS-1:0] chained;
  logic [  SLOTS-1:0] fast;
  logic [  SLOTS-1:0] grant;
  logic [     SW-1:0] tail_slot;
  logic [  SLOTS-1:0] rr_mask_r;
  logic [  SLOTS-1:0] rr_mask_nxt;
  logic [  SLOTS-1:0] rr_masked;

  localparam logic [SLOTS-1:0] ONE = {{(SLOTS - 1) {1'b0}}, 1'b1};

  // Find the lowest free slot
  always_comb begin
    o_free_slot = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (!busy_r[i]) o_free_slot = SW'(i);
    end
  end

  assign o_free_valid = !(&busy_r);
  assign alloc_vec = i_alloc ? ONE << o_free_slot : '0;
  assign release_vec = i_release ? ONE << i_release_slot : '0;
  assign free_vec = i_free ? ONE << i_free_slot : '0;

  // Compare IDs against every busy slot
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      o_alloc_match[i] = busy_r[i] && id_r[i] == i_alloc_id;
      o_query_match[i] = busy_r[i] && id_r[i] == i_query_id;
    end
  end

  // A tail released in this cycle no longer holds back the new slot, because
  // the release only clears waits that are already recorded.
  assign tail_match = i_alloc ? o_alloc_match & tail_r & ~release_vec : '0;

  always_comb begin
    tail_slot = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (tail_match[i]) tail_slot = tail_slot | SW'(i);
    end
  end

  // Update slot state
  always_comb begin
    busy_nxt = (busy_r | alloc_vec) & ~free_vec;
    tail_nxt = (tail_r & ~tail_match & ~release_vec) | alloc_vec;
    done_nxt = (done_r | i_done_set) & ~free_vec;
    picked_nxt   = (picked_r | (i_pick_take ? grant : '0) | (i_fast_take ? ONE << o_fast_slot : '0)) &
                   ~free_vec;
    released_nxt = (released_r | release_vec) & ~free_vec;
    wait_nxt = wait_r;
    for (int i = 0; i < SLOTS; i++) begin
      if (i_release && wait_r[i] && prev_r[i] == i_release_slot) wait_nxt[i] = 1'b0;
    end
    if (i_alloc) begin
      wait_nxt[o_free_slot] = ORDER && |tail_match;
      done_nxt[o_free_slot] = i_alloc_done;
      picked_nxt[o_free_slot] = 1'b0;
      released_nxt[o_free_slot] = 1'b0;
    end
    tail_nxt = tail_nxt & busy_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r     <= '0;
      tail_r     <= '0;
      wait_r     <= '0;
      done_r     <= '0;
      picked_r   <= '0;
      released_r <= '0;
    end else begin
      busy_r     <= busy_nxt;
      tail_r     <= tail_nxt;
      wait_r     <= wait_nxt;
      done_r     <= done_nxt;
      picked_r   <= picked_nxt;
      released_r <= released_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      id_r[o_free_slot]   <= i_alloc_id;
      prev_r[o_free_slot] <= tail_slot;
    end
  end

  assign o_free_next = !(&busy_nxt);
  assign o_busy = busy_r;

  // Pick the next slot whose response may go out
  assign eligible = busy_r & done_r & ~wait_r & ~picked_r;

  // Offer a slot completing in this cycle, so the response can start without
  // waiting a cycle for its done bit
  always_comb begin
    fast = EARLY && ORDER ? i_done_set & busy_r & ~done_r & ~wait_r & ~picked_r : '0;
    o_fast_slot = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (fast[i]) o_fast_slot = SW'(i);
    end
  end

  assign o_fast_valid = |fast;

  // With nothing else ready, hand over to the same-ID successor of the slot
  // being released, so a single-ID stream runs without a gap between bursts.
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      chained[i] = EARLY && i_release && busy_r[i] && done_r[i] && wait_r[i] && !picked_r[i] &&
                   prev_r[i] == i_release_slot;
    end
  end

  // Take the first eligible slot at or above the pointer, else the first at all
  assign rr_masked = eligible & rr_mask_r;

  always_comb begin
    o_pick_slot = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (chained[i]) o_pick_slot = SW'(i);
    end
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (eligible[i]) o_pick_slot = SW'(i);
    end
    if (|rr_masked) begin
      for (int i = SLOTS - 1; i >= 0; i--) begin
        if (rr_masked[i]) o_pick_slot = SW'(i);
      end
    end
    grant = ONE << o_pick_slot;
  end

  // Move the pointer just past the slot taken
  always_comb begin
    rr_mask_nxt = rr_mask_r;
    if (i_pick_take) begin
      for (int i = 0; i < SLOTS; i++) rr_mask_nxt[i] = SW'(i) > o_pick_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rr_mask_r <= '1;
    else rr_mask_r <= rr_mask_nxt;
  end

  assign o_pick_valid = ORDER && (|eligible || |chained);

  // Keep an age matrix where later choices need it
  if (AGE) begin : g_age
    logic [SLOTS-1:0][SLOTS-1:0] older_r;

    always_ff @(posedge i_clk) begin
      for (int i = 0; i < SLOTS; i++) begin
        if (alloc_vec[i]) older_r[i] <= busy_r & ~free_vec;
        else older_r[i] <= older_r[i] & ~free_vec;
      end
    end

    assign o_older = older_r;
  end else begin : g_no_age
    assign o_older = '0;
  end

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_free_valid);
  a_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_done_set & ~busy_r) == '0);
  a_fast_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_fast_take |-> o_fast_valid && !i_pick_take);
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_take |-> o_pick_valid);
  a_release_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_release |-> (picked_r[i_release_slot] ||
                                  (i_pick_take && o_pick_slot == i_release_slot)) &&
                   !released_r[i_release_slot]);
  a_free_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> busy_r[i_free_slot]);
  // A caller that keeps same-ID order itself never picks or releases
  if (ORDER) begin : g_assert_order
    a_free_released :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> released_r[i_free_slot]);
  end else begin : g_assert_no_order
    a_no_pick :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pick_take && !i_fast_take && !i_release);
  end
  a_one_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(tail_match));
  a_wait_on_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wait_r & ~busy_r) == '0);
`endif

endmodule
