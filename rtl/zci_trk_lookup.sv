// Tracker lookup issue

module zci_trk_lookup
  import zci_pkg::*;
  import zci_trk_pkg::*;
#(
    parameter int TRACKERS = NUM_TRK
) (
    input logic i_clk,
    input logic i_rst_n,

    // Replays and chain heads
    input  logic       [TRACKERS-1:0] i_req,
    output logic       [TRACKERS-1:0] o_grant,
    // Only the lookup fields of a tracker are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  trk_state_t                i_state[TRACKERS],
    /* verilator lint_on UNUSEDSIGNAL */

    // Allocation of this cycle
    input  logic       i_alloc_valid,
    input  trk_t       i_alloc_idx,
    // QoS, address and write buffer fields are for the arbiter
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_t       i_alloc_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  line_addr_t i_alloc_line,
    output logic       o_direct,

    // Way locks of the trackers
    input logic       [TRACKERS-1:0] i_lock,
    input line_addr_t [TRACKERS-1:0] i_lines,
    input sf_way_t    [TRACKERS-1:0] i_ways,

    // Snoop filter request
    output logic        o_lkp_valid,
    output sf_lkp_req_t o_lkp,
    input  logic        i_lkp_ready,
    // Read by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        i_lkp_rsp_valid,
    input  trk_t        i_lkp_rsp_trk,
    /* verilator lint_on UNUSEDSIGNAL */

    // Stages of the filter pipeline, with the exclusive check made at the second
    output lkp_info_t               o_chk,
    input  logic                    i_excl_pass,
    output lkp_info_t               o_stage,
    output logic      [SF_WAYS-1:0] o_stage_locks,
    output logic                    o_stage_excl_pass
);

  lkp_info_t                pick_r;
  lkp_info_t                pick_nxt;
  logic      [TRACKERS-1:0] lkp_pick_grant;
  logic                     lkp_load;
  logic                     pick_load;
  lkp_info_t                lkp_src;
  logic      [ SF_WAYS-1:0] lkp_src_mask;
  lkp_info_t                lkp_r;
  lkp_info_t                lkp_nxt;
  lkp_info_t                a1_r;
  lkp_info_t                a2_r;
  lkp_info_t                a3_r;
  logic      [ SF_WAYS-1:0] a3_locks_r;
  logic                     a3_excl_pass_r;

  assign lkp_load  = !lkp_r.valid || i_lkp_ready;
  assign pick_load = !pick_r.valid || lkp_load;

  // Stage a replay or chain-head lookup one cycle ahead of the filter request
  zci_rr_pick #(
      .N(TRACKERS)
  ) u_pick_lkp (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_req),
      .i_advance(pick_load),
      .o_grant  (lkp_pick_grant)
  );

  assign o_grant = pick_load ? lkp_pick_grant : '0;

  always_comb begin
    trk_t index;
    index    = trk_index(lkp_pick_grant);
    pick_nxt = pick_r;
    if (pick_load) begin
      pick_nxt.valid     = |lkp_pick_grant;
      pick_nxt.trk       = index;
      pick_nxt.txn       = i_state[index].txn;
      pick_nxt.line      = i_state[index].line;
      pick_nxt.port      = i_state[index].port;
      pick_nxt.id        = i_state[index].id;
      pick_nxt.excl      = i_state[index].excl;
      pick_nxt.full_line = i_state[index].full_line;
      pick_nxt.sent_mask = i_state[index].avoid;
    end
  end

  // Send a staged lookup first, else the allocation of this cycle
  always_comb begin
    lkp_src  = '0;
    o_direct = 1'b0;
    if (pick_r.valid) begin
      lkp_src = pick_r;
    end else if (i_alloc_valid) begin
      lkp_src.valid     = 1'b1;
      lkp_src.trk       = i_alloc_idx;
      lkp_src.txn       = i_alloc_req.txn;
      lkp_src.line      = i_alloc_line;
      lkp_src.port      = i_alloc_req.port;
      lkp_src.id        = i_alloc_req.id;
      lkp_src.excl      = i_alloc_req.excl;
      lkp_src.full_line = i_alloc_req.full_line;
      o_direct          = lkp_load;
    end
    lkp_src_mask = lkp_src.sent_mask | set_locks(i_lock, i_lines, i_ways, line_set(lkp_src.line));
    lkp_nxt = lkp_r;
    if (lkp_load) begin
      lkp_nxt           = lkp_src;
      lkp_nxt.sent_mask = lkp_src_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_r.valid <= 1'b0;
      lkp_r.valid  <= 1'b0;
      a1_r.valid   <= 1'b0;
      a2_r.valid   <= 1'b0;
      a3_r.valid   <= 1'b0;
    end else begin
      pick_r.valid <= pick_nxt.valid;
      lkp_r.valid  <= lkp_nxt.valid;
      a1_r.valid   <= lkp_r.valid && i_lkp_ready;
      a2_r.valid   <= a1_r.valid;
      a3_r.valid   <= a2_r.valid;
    end
  end

  // Lookup payload along the filter pipeline
  always_ff @(posedge i_clk) begin
    {pick_r.trk, pick_r.txn, pick_r.line, pick_r.port, pick_r.id, pick_r.excl, pick_r.full_line,
     pick_r.sent_mask} <= {
      pick_nxt.trk,
      pick_nxt.txn,
      pick_nxt.line,
      pick_nxt.port,
      pick_nxt.id,
      pick_nxt.excl,
      pick_nxt.full_line,
      pick_nxt.sent_mask
    };
    {lkp_r.trk, lkp_r.txn, lkp_r.line, lkp_r.port, lkp_r.id, lkp_r.excl, lkp_r.full_line,
     lkp_r.sent_mask} <= {
      lkp_nxt.trk,
      lkp_nxt.txn,
      lkp_nxt.line,
      lkp_nxt.port,
      lkp_nxt.id,
      lkp_nxt.excl,
      lkp_nxt.full_line,
      lkp_nxt.sent_mask
    };
    {a1_r.trk, a1_r.txn, a1_r.line, a1_r.port, a1_r.id, a1_r.excl, a1_r.full_line,
     a1_r.sent_mask} <= {
      lkp_r.trk,
      lkp_r.txn,
      lkp_r.line,
      lkp_r.port,
      lkp_r.id,
      lkp_r.excl,
      lkp_r.full_line,
      lkp_r.sent_mask
    };
    {a2_r.trk, a2_r.txn, a2_r.line, a2_r.port, a2_r.id, a2_r.excl, a2_r.full_line,
     a2_r.sent_mask} <= {
      a1_r.trk, a1_r.txn, a1_r.line, a1_r.port, a1_r.id, a1_r.excl, a1_r.full_line, a1_r.sent_mask
    };
    {a3_r.trk, a3_r.txn, a3_r.line, a3_r.port, a3_r.id, a3_r.excl, a3_r.full_line,
     a3_r.sent_mask} <= {
      a2_r.trk, a2_r.txn, a2_r.line, a2_r.port, a2_r.id, a2_r.excl, a2_r.full_line, a2_r.sent_mask
    };
    a3_locks_r <= set_locks(i_lock, i_lines, i_ways, line_set(a2_r.line));
    a3_excl_pass_r <= i_excl_pass;
  end

  assign o_lkp_valid       = lkp_r.valid;
  assign o_lkp.trk         = lkp_r.trk;
  assign o_lkp.line        = lkp_r.line;
  assign o_lkp.lock_mask   = lkp_r.sent_mask;
  assign o_chk             = a2_r;
  assign o_stage           = a3_r;
  assign o_stage_locks     = a3_locks_r;
  assign o_stage_excl_pass = a3_excl_pass_r;

`ifndef SYNTHESIS
  logic lkp_sent;

  assign lkp_sent = lkp_r.valid && i_lkp_ready;

  a_lkp_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_lkp_rsp_valid == a3_r.valid && (!i_lkp_rsp_valid || i_lkp_rsp_trk == a3_r.trk));
  a_lkp_three_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lkp_sent |-> ##3 i_lkp_rsp_valid);
`endif

endmodule
