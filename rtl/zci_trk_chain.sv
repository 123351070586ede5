// Tracker line chain checks

module zci_trk_chain
  import zci_pkg::*;
  import zci_trk_pkg::*;
#(
    parameter int TRACKERS = NUM_TRK
) (
    input logic i_clk,
    input logic i_rst_n,

    // Trackers and their lines
    input logic       [TRACKERS-1:0] i_valid,
    input logic       [TRACKERS-1:0] i_holds,
    input logic       [TRACKERS-1:0] i_wait_pred,
    input line_addr_t [TRACKERS-1:0] i_lines,
    input logic       [TRACKERS-1:0] i_alt,
    input line_addr_t [TRACKERS-1:0] i_alt_lines,
    input logic       [TRACKERS-1:0] i_lock,
    input sf_way_t    [TRACKERS-1:0] i_ways,

    // Allocations and the predecessor search
    input logic       [TRACKERS-1:0] i_fresh,
    input logic                      i_alloc_valid,
    input line_addr_t                i_alloc_line,
    input logic       [TRACKERS-1:0] i_alloc_pred,

    // Victim taken by an eviction or a hand-over
    input logic       i_victim_take,
    input line_addr_t i_victim_line,
    input sf_way_t    i_victim_way,

    // Lock taken by a lookup decision
    input logic       i_lkp_lock,
    input sf_way_t    i_lkp_way,
    input line_addr_t i_lkp_line
);

`ifndef SYNTHESIS
  typedef logic [TRACKERS-1:0] trk_vec_t;

  // Lock of a lookup decision, which its entry applies one cycle later
  logic    lkp_cmd_lock_r;
  sf_way_t lkp_cmd_way_r;
  sf_set_t lkp_cmd_set_r;

  always_ff @(posedge i_clk) begin
    lkp_cmd_lock_r <= i_rst_n && i_lkp_lock;
    lkp_cmd_way_r  <= i_lkp_way;
    lkp_cmd_set_r  <= line_set(i_lkp_line);
  end

  // Keep the allocation order of the live trackers, older_r[i][j] when i came first
  trk_vec_t [TRACKERS-1:0] older_r;
  trk_vec_t                holds_prev_r;
  trk_vec_t                head_prev_r;

  function automatic logic chain_member(int k, line_addr_t query);
    return i_valid[k] && (i_lines[k] == query || (i_alt[k] && i_alt_lines[k] == query));
  endfunction

  function automatic logic chain_share(int i, int j);
    return chain_member(i, i_lines[j]) || (i_alt[j] && chain_member(i, i_alt_lines[j]));
  endfunction

  function automatic logic chain_youngest(int k, line_addr_t query);
    logic result;
    result = chain_member(k, query);
    for (int j = 0; j < TRACKERS; j++) begin
      if (j != k && chain_member(j, query) && older_r[k][j]) result = 1'b0;
    end
    return result;
  endfunction

  function automatic logic chain_older_holder(int k);
    logic result;
    result = 1'b0;
    for (int i = 0; i < TRACKERS; i++) begin
      if (i != k && i_valid[i] && i_holds[i] && older_r[i][k] && chain_share(i, k)) begin
        result = 1'b1;
      end
    end
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < TRACKERS; j++) begin
      if (i_fresh[j]) begin
        for (int i = 0; i < TRACKERS; i++) begin
          older_r[i][j] <= i != j && i_valid[i];
          older_r[j][i] <= 1'b0;
        end
      end
      holds_prev_r[j] <= i_rst_n && i_valid[j] && i_holds[j];
      head_prev_r[j]  <= !i_wait_pred[j] && !chain_older_holder(j);
    end
  end

  for (genvar i = 0; i < TRACKERS; i++) begin : g_chain
    for (genvar j = i + 1; j < TRACKERS; j++) begin : g_pair
      a_one_owner :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       !(i_valid[i] && i_holds[i] && !i_wait_pred[i] && i_valid[j] &&
                         i_holds[j] && !i_wait_pred[j] && chain_share(
          i, j
      )));
    end
    a_waits_behind_holder :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_valid[i] && chain_older_holder(
        i
    )) || (i_holds[i] && i_wait_pred[i]));
    a_release_at_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !(holds_prev_r[i] && !(i_valid[i] && i_holds[i]) && !i_fresh[i]) ||
                     head_prev_r[i]);
    a_link_youngest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !i_alloc_valid || i_alloc_pred[i] == (i_holds[i] && chain_youngest(
        i, i_alloc_line
    )));
    a_victim_untracked_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_victim_take || !chain_member(
        i, i_victim_line
    ));
    a_victim_way_unlocked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !i_victim_take || !(i_lock[i] && line_set(
        i_lines[i]
    ) == line_set(
        i_victim_line
    ) && i_ways[i] == i_victim_way));
  end
  a_victim_not_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_victim_take || !(i_alloc_valid && i_alloc_line == i_victim_line));
  a_lkp_apply_lock_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_victim_take |-> !(lkp_cmd_lock_r && lkp_cmd_set_r == line_set(
      i_victim_line
  ) && lkp_cmd_way_r == i_victim_way));

  // Way locks
  for (genvar i = 0; i < TRACKERS; i++) begin : g_lock
    for (genvar j = i + 1; j < TRACKERS; j++) begin : g_pair
      a_one_lock_per_way :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       !(i_lock[i] && i_lock[j] && i_ways[i] == i_ways[j] &&
                         line_set(
          i_lines[i]
      ) == line_set(
          i_lines[j]
      )));
    end
  end
`endif

endmodule
