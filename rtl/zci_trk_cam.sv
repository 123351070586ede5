// Tracker CAM, allocation and write records

module zci_trk_cam
  import zci_pkg::*;
  import zci_trk_pkg::*;
#(
    parameter int SLICE    = 0,
    parameter int TRACKERS = NUM_TRK,
    localparam int WSLOT_W = $clog2(ACE_WR_SLOTS),
    localparam int GROUP = 8,
    localparam int GROUPS = (TRACKERS + GROUP - 1) / GROUP
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tracker lines and chain marks
    input logic       [TRACKERS-1:0] i_valid,
    input line_addr_t [TRACKERS-1:0] i_lines,
    input logic       [TRACKERS-1:0] i_tail,
    input line_addr_t [TRACKERS-1:0] i_alt_lines,
    input logic       [TRACKERS-1:0] i_alt_tail,
    input logic       [TRACKERS-1:0] i_holds,
    input logic       [TRACKERS-1:0] i_wait_pred,
    input ace_mask_t  [TRACKERS-1:0] i_wpend,

    // Allocation and eviction tracker
    input  logic                      i_alloc_valid,
    input  line_addr_t                i_alloc_line,
    input  logic                      i_alloc_mu,
    input  port_t                     i_alloc_port,
    input  logic                      i_alloc_write,
    input  logic       [ WSLOT_W-1:0] i_alloc_slot,
    input  logic                      i_evict_go,
    input  logic       [TRACKERS-1:0] i_retire,
    output logic       [TRACKERS-1:0] o_alloc_onehot,
    output logic       [  GROUPS-1:0] o_alloc_group,
    output trk_t                      o_alloc_idx,
    output logic       [TRACKERS-1:0] o_evict_onehot,
    output logic       [  GROUPS-1:0] o_evict_group,
    output logic                      o_evict_free,
    output logic       [TRACKERS-1:0] o_untail,
    output logic       [TRACKERS-1:0] o_untail_alt,
    output logic       [TRACKERS-1:0] o_pred,
    output logic                      o_pred_valid,
    output trk_t                      o_pred_idx,
    output logic                      o_bypass,
    output trk_t                      o_bypass_target,

    // Line of the snoop sent in this cycle
    input line_addr_t i_snp_line,
    output logic [TRACKERS-1:0] o_snp_match,
    output ace_mask_t o_snp_record_wb,
    output ace_mask_t o_snp_record_wc,

    // Memory-update writes past their completion
    input logic i_done_set,
    input logic [1:0] i_done_port,
    input logic [WSLOT_W-1:0] i_done_slot,
    input line_addr_t i_done_line,
    input logic i_done_wc,
    input logic [NUM_ACE-1:0] i_mu_bdone_valid,
    input wcancel_t [NUM_ACE-1:0] i_mu_bdone,

    // Write-pending cancels
    input  logic      [ NUM_ACE-1:0] i_wcancel_valid,
    input  wcancel_t  [ NUM_ACE-1:0] i_wcancel,
    output ace_mask_t [TRACKERS-1:0] o_wcancel_sel
);

  typedef logic [TRACKERS-1:0] trk_vec_t;
  typedef logic [GROUPS*GROUP-1:0] pad_vec_t;

  typedef logic [GROUP-1:0] group_vec_t;
  typedef logic [GROUPS-1:0] groups_vec_t;

  // Lowest and highest set bit of a group and of the group summary
  function automatic group_vec_t group_lowest(group_vec_t vector);
    group_vec_t first;
    for (int i = 0; i < GROUP; i++) begin
      first[i] = vector[i];
      for (int j = 0; j < i; j++) first[i] = first[i] && !vector[j];
    end
    return first;
  endfunction

  function automatic group_vec_t group_highest(group_vec_t vector);
    group_vec_t last;
    for (int i = 0; i < GROUP; i++) begin
      last[i] = vector[i];
      for (int j = i + 1; j < GROUP; j++) last[i] = last[i] && !vector[j];
    end
    return last;
  endfunction

  function automatic groups_vec_t summary_lowest(groups_vec_t vector);
    groups_vec_t first;
    for (int i = 0; i < GROUPS; i++) begin
      first[i] = vector[i];
      for (int j = 0; j < i; j++) first[i] = first[i] && !vector[j];
    end
    return first;
  endfunction

  function automatic groups_vec_t summary_highest(groups_vec_t vector);
    groups_vec_t last;
    for (int i = 0; i < GROUPS; i++) begin
      last[i] = vector[i];
      for (int j = i + 1; j < GROUPS; j++) last[i] = last[i] && !vector[j];
    end
    return last;
  endfunction

  // Free trackers

  // Keep the lowest and highest free trackers in registers, picked a cycle ahead from the
  // free trackers after this cycle's allocation, eviction and retirement, so that the
  // allocation cycle starts at a flop. The pick runs in two levels of eight, so that no
  // carry or priority chain runs across all trackers.
  pad_vec_t                 lowest_r;
  pad_vec_t                 highest_r;
  groups_vec_t              lowest_group_r;
  groups_vec_t              highest_group_r;
  trk_t                     alloc_idx_r;
  groups_vec_t              alloc_copy;
  groups_vec_t              evict_copy;
  pad_vec_t                 alloc_take;
  pad_vec_t                 evict_take;
  pad_vec_t                 free_kept;
  groups_vec_t              any_free;
  group_vec_t  [GROUPS-1:0] group_first;
  group_vec_t  [GROUPS-1:0] group_last;
  groups_vec_t              first_group;
  groups_vec_t              last_group;
  pad_vec_t                 lowest_nxt;
  pad_vec_t                 highest_nxt;
  trk_t        [GROUPS-1:0] group_idx;
  trk_t                     alloc_idx_nxt;

  // Gate the allocation and the eviction for each group by the registered group of its pick,
  // so that neither late enable drives more than one gate per group here
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      alloc_copy[g] = i_alloc_valid && lowest_group_r[g];
      evict_copy[g] = i_evict_go && highest_group_r[g];
    end
  end

  // Take the lowest free tracker for the request and the highest for an eviction
  always_comb begin
    free_kept = '0;
    free_kept[TRACKERS-1:0] = ~i_valid | i_retire;
    for (int t = 0; t < GROUPS * GROUP; t++) begin
      alloc_take[t] = alloc_copy[t/GROUP] && lowest_r[t];
      evict_take[t] = highest_r[t] && !alloc_take[t];
    end
    free_kept = free_kept & ~alloc_take;
  end

  // Pick inside each group with and without the eviction, which is decided late and only
  // selects one. The eviction tracker lies in the group of the registered highest pick.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_vec_t kept;
      group_vec_t left;
      kept           = free_kept[g*GROUP+:GROUP];
      left           = kept & ~evict_take[g*GROUP+:GROUP];
      any_free[g]    = evict_copy[g] ? |left : |kept;
      group_first[g] = evict_copy[g] ? group_lowest(left) : group_lowest(kept);
      group_last[g]  = evict_copy[g] ? group_highest(left) : group_highest(kept);
    end
  end

  assign first_group = summary_lowest(any_free);
  assign last_group  = summary_highest(any_free);

  // Encode the index inside each group before the group pick
  always_comb begin
    alloc_idx_nxt = '0;
    for (int g = 0; g < GROUPS; g++) begin
      group_idx[g] = '0;
      for (int i = 0; i < GROUP; i++) begin
        if (group_first[g][i]) group_idx[g] = group_idx[g] | trk_t'(g * GROUP + i);
      end
      lowest_nxt[g*GROUP+:GROUP]  = first_group[g] ? group_first[g] : '0;
      highest_nxt[g*GROUP+:GROUP] = last_group[g] ? group_last[g] : '0;
      if (first_group[g]) alloc_idx_nxt = alloc_idx_nxt | group_idx[g];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lowest_r        <= pad_vec_t'(1);
      highest_r       <= pad_vec_t'(1) << (TRACKERS - 1);
      lowest_group_r  <= groups_vec_t'(1);
      highest_group_r <= groups_vec_t'(1) << (GROUPS - 1);
      alloc_idx_r     <= '0;
    end else begin
      lowest_r        <= lowest_nxt;
      highest_r       <= highest_nxt;
      lowest_group_r  <= first_group;
      highest_group_r <= last_group;
      alloc_idx_r     <= alloc_idx_nxt;
    end
  end

  assign o_alloc_onehot = lowest_r[TRACKERS-1:0];
  assign o_alloc_group  = lowest_group_r;
  assign o_alloc_idx    = alloc_idx_r;
  assign o_evict_onehot = evict_take[TRACKERS-1:0];
  assign o_evict_group  = highest_group_r;
  assign o_evict_free   = |evict_take;

  // Allocation match

  trk_vec_t alloc_match;
  trk_vec_t alt_match;
  trk_vec_t tail_match;
  trk_vec_t alt_tail_match;
  trk_vec_t head;

  // Compare the new line with the line and the second line of every tracker
  zci_trk_cam_line #(
      .TRACKERS(TRACKERS)
  ) u_line_alloc (
      .i_lines(i_lines),
      .i_query(i_alloc_line),
      .o_match(alloc_match)
  );

  zci_trk_cam_line #(
      .TRACKERS(TRACKERS)
  ) u_line_alt (
      .i_lines(i_alt_lines),
      .i_query(i_alloc_line),
      .o_match(alt_match)
  );

  // Link behind the tail that holds the line
  assign tail_match     = alloc_match & i_tail;
  assign alt_tail_match = alt_match & i_alt_tail;
  assign o_pred         = (tail_match | alt_tail_match) & i_holds;
  assign o_pred_valid   = |o_pred;
  assign o_pred_idx     = trk_index(o_pred);
  assign o_untail       = i_alloc_valid ? tail_match : '0;
  assign o_untail_alt   = i_alloc_valid ? alt_tail_match : '0;

  // Bypass the chain head that waits on a pending write of the same port
  always_comb begin
    ace_mask_t port;
    port = port_mask(i_alloc_port);
    for (int t = 0; t < TRACKERS; t++) begin
      head[t] = i_alloc_mu && alloc_match[t] && i_holds[t] && !i_wait_pred[t] &&
          (i_wpend[t] & port) != '0;
    end
  end

  assign o_bypass        = |head;
  assign o_bypass_target = trk_index(head);

  // Snoop match

  trk_vec_t snp_match;

  zci_trk_cam_line #(
      .TRACKERS(TRACKERS)
  ) u_line_snp (
      .i_lines(i_lines),
      .i_query(i_snp_line),
      .o_match(snp_match)
  );

  assign o_snp_match = snp_match & i_valid;

  // Memory-update writes past their completion

  // A memory-update tracker retires once its completion is taken, but its port counts the
  // write as pending until the B handshake. The record lets a later snoop of the line take
  // such an answer as a write that is already in memory. It is written when the completion
  // leaves, at least two cycles before the port can give the B, and dropped by the port's
  // pulse for that B. A new tracker of the same write slot, or of the same port and line,
  // also drops it, because the port reuses a slot and its master uses the line again only
  // after the WACK.
  localparam int RECORDS = NUM_ACE * ACE_WR_SLOTS;

  logic [NUM_ACE-1:0][ACE_WR_SLOTS-1:0] done_valid_r;
  logic [NUM_ACE-1:0][ACE_WR_SLOTS-1:0] done_valid_nxt;
  logic [NUM_ACE-1:0][ACE_WR_SLOTS-1:0] done_wc_r;
  line_addr_t [NUM_ACE-1:0][ACE_WR_SLOTS-1:0] done_line_r;
  logic [NUM_ACE-1:0][ACE_WR_SLOTS-1:0] record_alloc_match;
  logic [NUM_ACE-1:0][ACE_WR_SLOTS-1:0] record_bdone_match;
  logic [NUM_ACE-1:0][ACE_WR_SLOTS-1:0] record_snp_match;
  logic [NUM_ACE-1:0] bdone_here;
  logic [1:0] done_port;
  logic [WSLOT_W-1:0] done_slot;
  logic [1:0] alloc_ace;
  logic alloc_from_ace;

  assign done_port = i_done_port;
  assign done_slot = i_done_slot;
  assign alloc_ace = i_alloc_port[1:0];
  assign alloc_from_ace = i_alloc_port < PORT_W'(NUM_ACE);

  // Compare the records with the allocation, the B pulses and the snoop
  zci_trk_cam_line #(
      .TRACKERS(RECORDS)
  ) u_line_record_alloc (
      .i_lines(done_line_r),
      .i_query(i_alloc_line),
      .o_match(record_alloc_match)
  );

  for (genvar p = 0; p < NUM_ACE; p++) begin : g_record_bdone
    zci_trk_cam_line #(
        .TRACKERS(ACE_WR_SLOTS)
    ) u_line_record_bdone (
        .i_lines(done_line_r[p]),
        .i_query(i_mu_bdone[p].line),
        .o_match(record_bdone_match[p])
    );

    assign bdone_here[p] = i_mu_bdone_valid[p] && i_mu_bdone[p].line[0] == 1'(SLICE);
  end

  zci_trk_cam_line #(
      .TRACKERS(RECORDS)
  ) u_line_record_snp (
      .i_lines(done_line_r),
      .i_query(i_snp_line),
      .o_match(record_snp_match)
  );

  // Drop records by the B pulses and the allocation, then write the new one
  always_comb begin
    done_valid_nxt = done_valid_r;
    for (int p = 0; p < NUM_ACE; p++) begin
      if (bdone_here[p]) done_valid_nxt[p] = done_valid_nxt[p] & ~record_bdone_match[p];
    end
    if (i_alloc_valid && alloc_from_ace) begin
      done_valid_nxt[alloc_ace] = done_valid_nxt[alloc_ace] & ~record_alloc_match[alloc_ace];
      if (i_alloc_write) done_valid_nxt[alloc_ace][i_alloc_slot] = 1'b0;
    end
    if (i_done_set) done_valid_nxt[done_port][done_slot] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) done_valid_r <= '0;
    else done_valid_r <= done_valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (i_done_set) begin
      done_line_r[done_port][done_slot] <= i_done_line;
      done_wc_r[done_port][done_slot]   <= i_done_wc;
    end
  end

  // Name the ports whose records hold the snooped line
  always_comb begin
    for (int p = 0; p < NUM_ACE; p++) begin
      o_snp_record_wb[p] = |(done_valid_r[p] & record_snp_match[p] & ~done_wc_r[p]);
      o_snp_record_wc[p] = |(done_valid_r[p] & record_snp_match[p] & done_wc_r[p]);
    end
  end

  // Write-pending cancels

  // Search the four ports in parallel. A cancel has no ready and each port can
  // send one in consecutive cycles, so four ports can outrun one shared search,
  // and a lost cancel would leave its waiting tracker waiting for good.
  trk_vec_t [NUM_ACE-1:0] cancel_match;
  logic     [NUM_ACE-1:0] cancel_here;

  for (genvar p = 0; p < NUM_ACE; p++) begin : g_cancel
    zci_trk_cam_line #(
        .TRACKERS(TRACKERS)
    ) u_line_cancel (
        .i_lines(i_lines),
        .i_query(i_wcancel[p].line),
        .o_match(cancel_match[p])
    );

    assign cancel_here[p] = i_wcancel_valid[p] && i_wcancel[p].line[0] == 1'(SLICE);
  end

  // Record the port of each cancel in the trackers of its line
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      o_wcancel_sel[t] = '0;
      for (int p = 0; p < NUM_ACE; p++) begin
        if (cancel_here[p] && cancel_match[p][t]) begin
          o_wcancel_sel[t] = o_wcancel_sel[t] | port_mask(i_wcancel[p].port);
        end
      end
    end
  end

  // Assertions

`ifndef SYNTHESIS
  // Reference picks and matches over whole lines
  trk_vec_t ref_lowest;
  trk_vec_t ref_highest;

  always_comb begin
    ref_lowest  = '0;
    ref_highest = '0;
    for (int t = TRACKERS - 1; t >= 0; t--) begin
      if (!i_valid[t]) ref_lowest = trk_vec_t'(1) << t;
    end
    for (int t = 0; t < TRACKERS; t++) begin
      if (!i_valid[t]) ref_highest = trk_vec_t'(1) << t;
    end
  end

  a_alloc_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_onehot == ref_lowest);
  a_evict_highest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_evict_onehot == (i_alloc_valid ? ref_highest & ~ref_lowest : ref_highest));
  a_evict_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evict_free == ($countones(
      ~i_valid
  ) > int'(i_alloc_valid)));
  a_alloc_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid != '1 |-> o_alloc_onehot == trk_vec_t'(1) << o_alloc_idx);
  for (genvar g = 0; g < GROUPS; g++) begin : g_group_check
    a_alloc_group :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_alloc_group[g] == |lowest_r[g*GROUP+:GROUP]);
    a_evict_group :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_evict_group[g] == |highest_r[g*GROUP+:GROUP]);
  end
  a_one_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> $onehot0(
      o_untail | o_untail_alt
  ));
  a_one_bypass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(head));
  a_alloc_in_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_alloc_valid |-> i_alloc_line[0] == 1'(SLICE));

  a_record_in_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_done_set |-> i_done_line[0] == 1'(SLICE));
  for (genvar p = 0; p < NUM_ACE; p++) begin : g_record_check
    for (genvar w = 0; w < ACE_WR_SLOTS; w++) begin : g_slot
      a_record_whole_line :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       done_valid_r[p][w] && i_mu_bdone_valid[p] &&
                       i_mu_bdone[p].line == done_line_r[p][w] && !(i_done_set &&
                       done_port == 2'(p) && done_slot == WSLOT_W'(w)) |=> !done_valid_r[p][w]);
    end
  end

  for (genvar t = 0; t < TRACKERS; t++) begin : g_check
    a_line_in_slice :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (!i_valid[t] || i_lines[t][0] == 1'(SLICE)) &&
                     (!i_alt_tail[t] || i_alt_lines[t][0] == 1'(SLICE)));
    for (genvar p = 0; p < NUM_ACE; p++) begin : g_port
      a_cancel_whole_line :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       i_valid[t] && i_wcancel_valid[p] && i_wcancel[p].line == i_lines[t] |->
                       (o_wcancel_sel[t] & port_mask(
          i_wcancel[p].port
      )) != '0);
      a_cancel_same_line :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       i_valid[t] && i_wcancel_valid[p] && o_wcancel_sel[t] == port_mask(
          i_wcancel[p].port
      ) && i_wcancel_valid == NUM_ACE'(1) << p |-> i_wcancel[p].line == i_lines[t]);
    end
  end
`endif

endmodule
