// Tracker allocation

module zci_trk_alloc
  import zci_pkg::*;
  import zci_trk_pkg::*;
#(
    parameter  int TRACKERS      = NUM_TRK,
    parameter  int RESERVE_MU    = TRK_RSV_MU,
    parameter  int RESERVE_EVICT = TRK_RSV_EVICT,
    localparam int GROUP         = 8,
    localparam int GROUPS        = (TRACKERS + GROUP - 1) / GROUP
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation of this cycle with its CAM results
    input  logic                      i_alloc_valid,
    // QoS, address and write buffer fields are for the arbiter
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_t                      i_alloc_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  line_addr_t                i_alloc_line,
    input  logic                      i_alloc_mu,
    input  logic       [TRACKERS-1:0] i_alloc_onehot,
    input  logic       [  GROUPS-1:0] i_alloc_group,
    input  logic                      i_pred_valid,
    input  trk_t                      i_pred,
    input  logic                      i_bypass,
    input  trk_t                      i_bypass_target,
    input  logic                      i_lkp_direct,
    output logic       [TRACKERS-1:0] o_alloc_sel,
    output trk_alloc_t                o_alloc_entry  [TRACKERS],

    // Victim and eviction tracker of this cycle
    input  logic                i_victim_pending,
    input  logic                i_evict_go,
    input  logic [TRACKERS-1:0] i_evict_onehot,
    input  logic [  GROUPS-1:0] i_evict_group,
    output logic [TRACKERS-1:0] o_evict_sel,

    // Retirement of this cycle and the kind of its tracker
    input logic  i_retire_valid,
    input logic  i_retire_evict,
    input logic  i_retire_mu,
    input port_t i_retire_port,

    // Checks for the arbiter
    input  logic [  TRK_CNT_W-1:0] i_quota,
    output logic [ALLOC_KINDS-1:0] o_can_alloc_normal,
    output logic [ALLOC_KINDS-1:0] o_can_alloc_mu,
    output logic [  NUM_PORTS-1:0] o_port_ok,
    output logic [  NUM_PORTS-1:0] o_port_next_ok,

    // Room for a second tracker for the eviction
    output logic o_evict_room,

    // Read by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                i_evict_free,
    input logic [TRACKERS-1:0] i_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int CNT_W = TRK_CNT_W + 1;

  trk_alloc_t alloc_info;

  always_comb begin
    alloc_info               = '0;
    alloc_info.txn           = i_alloc_req.txn;
    alloc_info.line          = i_alloc_line;
    alloc_info.port          = i_alloc_req.port;
    alloc_info.slot          = i_alloc_req.slot;
    alloc_info.id            = i_alloc_req.id;
    alloc_info.prot          = i_alloc_req.prot;
    alloc_info.excl          = i_alloc_req.excl;
    alloc_info.full_line     = i_alloc_req.full_line;
    alloc_info.pred_valid    = i_pred_valid;
    alloc_info.pred          = i_pred;
    alloc_info.bypass        = i_bypass;
    alloc_info.bypass_target = i_bypass_target;
    alloc_info.lkp_direct    = i_lkp_direct;
  end

  // Give each group of eight entries its own copy of the allocation and eviction enables
  // and of the late CAM flags, gated by the registered group of the free pick. A copy is
  // then different in every group, so synthesis cannot merge the copies back into one
  // net that reaches all entries, and each drives one gate per entry of its group.
  logic [GROUPS-1:0] alloc_enable;
  logic [GROUPS-1:0] evict_enable;
  logic [GROUPS-1:0] bypass_copy;
  logic [GROUPS-1:0] pred_valid_copy;
  logic [GROUPS-1:0] lkp_direct_copy;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      alloc_enable[g]    = i_alloc_valid && i_alloc_group[g];
      evict_enable[g]    = i_evict_go && i_evict_group[g];
      bypass_copy[g]     = i_bypass && i_alloc_group[g];
      pred_valid_copy[g] = i_pred_valid && i_alloc_group[g];
      lkp_direct_copy[g] = i_lkp_direct && i_alloc_group[g];
    end
  end

  // Select the entries. An entry reads the CAM flags only when it is allocated, which
  // the mask never changes.
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      o_alloc_sel[t]              = alloc_enable[t/GROUP] && i_alloc_onehot[t];
      o_evict_sel[t]              = evict_enable[t/GROUP] && i_evict_onehot[t];
      o_alloc_entry[t]            = alloc_info;
      o_alloc_entry[t].bypass     = bypass_copy[t/GROUP] && i_alloc_onehot[t];
      o_alloc_entry[t].pred_valid = pred_valid_copy[t/GROUP] && i_alloc_onehot[t];
      o_alloc_entry[t].lkp_direct = lkp_direct_copy[t/GROUP] && i_alloc_onehot[t];
    end
  end

  // Accounting
  logic                            alloc_normal;
  logic [    CNT_W-1:0]            free_cnt_r;
  logic [    CNT_W-1:0]            evict_cnt_r;
  logic [    CNT_W-1:0]            mu_cnt_r;
  logic [NUM_PORTS-1:0][CNT_W-1:0] port_cnt_r;
  logic [    CNT_W-1:0]            free_cnt_nxt;
  logic [    CNT_W-1:0]            evict_cnt_nxt;
  logic [    CNT_W-1:0]            mu_cnt_nxt;
  logic [NUM_PORTS-1:0][CNT_W-1:0] port_cnt_nxt;
  int                              free_after;
  int                              reserve_evict;
  int                              reserve_mu;
  int                              mu_after;

  // Checks for the next cycle, one flop per case of its own allocation and victim
  logic [          2:0]            normal_ok_r;
  logic [          2:1]            normal_mu_ok_r;
  logic [          2:0]            mu_ok_r;
  logic [NUM_PORTS-1:0]            port_ok_r;
  logic [NUM_PORTS-1:0]            port_next_ok_r;
  logic [TRK_CNT_W-1:0]            quota_r;
  logic                            quota_changed_r;
  int                              normal_reserve_mu;

  assign alloc_normal = i_alloc_valid && !i_alloc_mu;

  // Keep the eviction and memory-update reserves out of reach of normal requests.
  // The checks are computed a cycle early from the counts after this cycle's
  // allocation and victim, without the retirement of this cycle, which only frees.
  // The outputs give the check for each kind of allocation that the arbiter may
  // have in flight, selected only by the registered victim flag, because the
  // arbiter selects among them with its own copy of the allocation register.
  always_comb begin
    mu_after = int'(mu_cnt_r) + int'(i_alloc_valid && i_alloc_mu);
    free_after = int'(free_cnt_r) - int'(i_alloc_valid) - int'(i_victim_pending);
    reserve_evict = (int'(evict_cnt_r) < RESERVE_EVICT) ? RESERVE_EVICT - int'(evict_cnt_r) : 0;
    reserve_mu = (mu_after < RESERVE_MU) ? RESERVE_MU - mu_after : 0;
    normal_reserve_mu = (mu_after + 1 < RESERVE_MU) ? RESERVE_MU - mu_after - 1 : 0;

    // Select by the victim of this cycle
    o_can_alloc_normal[ALLOC_NONE] = i_victim_pending ? normal_ok_r[1] : normal_ok_r[0];
    o_can_alloc_normal[ALLOC_NORMAL] = i_victim_pending ? normal_ok_r[2] : normal_ok_r[1];
    o_can_alloc_normal[ALLOC_MU] = i_victim_pending ? normal_mu_ok_r[2] : normal_mu_ok_r[1];
    o_can_alloc_mu[ALLOC_NONE] = i_victim_pending ? mu_ok_r[1] : mu_ok_r[0];
    o_can_alloc_mu[ALLOC_NORMAL] = i_victim_pending ? mu_ok_r[2] : mu_ok_r[1];
    o_can_alloc_mu[ALLOC_MU] = o_can_alloc_mu[ALLOC_NORMAL];

    // Hold every port for the cycle in which a new QUOTA reaches quota_r, because the
    // flops still hold the checks made against the old value, which can be higher.
    // The checks use the registered QUOTA, so that no path runs from i_quota to a port check.
    o_port_ok = quota_changed_r ? '0 : port_ok_r;
    o_port_next_ok = quota_changed_r ? '0 : port_next_ok_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      normal_ok_r     <= '0;
      normal_mu_ok_r  <= '0;
      mu_ok_r         <= '0;
      port_ok_r       <= '0;
      port_next_ok_r  <= '0;
      quota_r         <= TRK_CNT_W'(QUOTA_DEFAULT);
      quota_changed_r <= 1'b0;
    end else begin
      quota_r <= i_quota;
      quota_changed_r <= i_quota != quota_r;
      for (int k = 0; k < 3; k++) begin
        normal_ok_r[k] <= free_after - k > reserve_evict + reserve_mu;
        mu_ok_r[k]     <= free_after - k > reserve_evict;
      end

      // Leave out the step without an allocation, which a memory-update allocation never has
      for (int k = 1; k < 3; k++) begin
        normal_mu_ok_r[k] <= free_after - k > reserve_evict + normal_reserve_mu;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_ok_r[p] <= int'(port_cnt_r[p]) +
            int'(alloc_normal && i_alloc_req.port == port_t'(p)) < int'(quota_r);
        port_next_ok_r[p] <= int'(port_cnt_r[p]) +
            int'(alloc_normal && i_alloc_req.port == port_t'(p)) + 1 < int'(quota_r);
      end
    end
  end

  // Count trackers by class
  always_comb begin
    free_cnt_nxt  = free_cnt_r - CNT_W'(i_alloc_valid) - CNT_W'(i_evict_go);
    evict_cnt_nxt = evict_cnt_r + CNT_W'(i_evict_go);
    mu_cnt_nxt    = mu_cnt_r + CNT_W'(i_alloc_valid && i_alloc_mu);
    port_cnt_nxt  = port_cnt_r;
    if (alloc_normal) port_cnt_nxt[i_alloc_req.port] = port_cnt_r[i_alloc_req.port] + CNT_W'(1);
    if (i_retire_valid) begin
      free_cnt_nxt = free_cnt_nxt + CNT_W'(1);
      if (i_retire_evict) evict_cnt_nxt = evict_cnt_nxt - CNT_W'(1);
      else if (i_retire_mu) mu_cnt_nxt = mu_cnt_nxt - CNT_W'(1);
      else port_cnt_nxt[i_retire_port] = port_cnt_nxt[i_retire_port] - CNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_cnt_r  <= CNT_W'(TRACKERS);
      evict_cnt_r <= '0;
      mu_cnt_r    <= '0;
      port_cnt_r  <= '0;
    end else begin
      free_cnt_r  <= free_cnt_nxt;
      evict_cnt_r <= evict_cnt_nxt;
      mu_cnt_r    <= mu_cnt_nxt;
      port_cnt_r  <= port_cnt_nxt;
    end
  end

  // Take a second free tracker for the eviction, leaving the memory-update reserve alone.
  // The room for each kind of allocation comes from the counters alone, so that the
  // allocation only selects one and no arithmetic follows the request into the victim check.
  // Each flag needs a free tracker left after the allocation, so it implies the CAM's free
  // flag. That flag is left out, because it puts the search over every valid bit in front
  // of the victim decision.
  logic [ALLOC_KINDS-1:0] evict_room_kind;

  always_comb begin
    int reserve_idle;
    int reserve_after_mu;
    reserve_idle = (int'(mu_cnt_r) < RESERVE_MU) ? RESERVE_MU - int'(mu_cnt_r) : 0;
    reserve_after_mu = (int'(mu_cnt_r) + 1 < RESERVE_MU) ? RESERVE_MU - int'(mu_cnt_r) - 1 : 0;
    evict_room_kind[ALLOC_NONE] = int'(free_cnt_r) > reserve_idle;
    evict_room_kind[ALLOC_NORMAL] = int'(free_cnt_r) - 1 > reserve_idle;
    evict_room_kind[ALLOC_MU] = int'(free_cnt_r) - 1 > reserve_after_mu;
  end

  assign o_evict_room = !i_alloc_valid ? evict_room_kind[ALLOC_NONE] :
      i_alloc_mu ? evict_room_kind[ALLOC_MU] : evict_room_kind[ALLOC_NORMAL];

`ifndef SYNTHESIS
  logic                    can_normal;
  logic                    can_mu;
  logic [   NUM_PORTS-1:0] port_ok;

  // Pad the picks to whole groups
  logic [GROUPS*GROUP-1:0] alloc_pad;
  logic [GROUPS*GROUP-1:0] evict_pad;

  always_comb begin
    alloc_pad               = '0;
    evict_pad               = '0;
    alloc_pad[TRACKERS-1:0] = i_alloc_onehot;
    evict_pad[TRACKERS-1:0] = i_evict_onehot;
  end

  // Select the checks as the arbiter does
  always_comb begin
    logic [1:0] kind;
    kind = 2'(!i_alloc_valid ? ALLOC_NONE : i_alloc_mu ? ALLOC_MU : ALLOC_NORMAL);
    can_normal = o_can_alloc_normal[kind];
    can_mu = o_can_alloc_mu[kind];
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_ok[p] = (alloc_normal && i_alloc_req.port == port_t'(p)) ? o_port_next_ok[p] :
          o_port_ok[p];
    end
  end

  // Allow no more than the counts of this cycle allow
  a_checks_within_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (!can_normal || free_after > reserve_evict + reserve_mu) &&
                   (!can_mu || free_after > reserve_evict));
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_ok_check
    a_port_ok_within_quota :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) port_ok[p] && $stable(
        quota_r
    ) |-> int'(port_cnt_r[p]) + int'(alloc_normal && i_alloc_req.port == port_t'(p)) <
        int'(quota_r));
  end
  a_alloc_normal_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !can_normal |=> !alloc_normal);
  a_alloc_mu_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !can_mu |=> !(i_alloc_valid && i_alloc_mu));
  a_evict_room_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_evict_room == (i_evict_free && int'(free_cnt_r) - int'(i_alloc_valid) >
                   ((mu_after < RESERVE_MU) ? RESERVE_MU - mu_after : 0)));
  a_evict_room_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evict_room |-> i_evict_free);
  a_alloc_sel_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_alloc_sel == (i_alloc_valid ? i_alloc_onehot : '0) &&
                   o_evict_sel == (i_evict_go ? i_evict_onehot : '0));
  for (genvar g = 0; g < GROUPS; g++) begin : g_group_check
    a_alloc_in_group :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (alloc_pad[g*GROUP+:GROUP] != '0) == i_alloc_group[g]);
    a_evict_in_group :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     evict_pad[g*GROUP+:GROUP] != '0 |-> i_evict_group[g]);
  end
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(free_cnt_r) == TRACKERS - $countones(
      i_valid
  ));
`endif

endmodule
