// PoC tracker

module zci_trk
  import zci_pkg::*;
  import zci_trk_pkg::*;
#(
    parameter int SLICE         = 0,
    parameter int TRACKERS      = NUM_TRK,
    parameter int RESERVE_MU    = TRK_RSV_MU,
    parameter int RESERVE_EVICT = TRK_RSV_EVICT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation
    input  logic                   i_alloc_valid,
    // QoS and write buffer fields are for the arbiter
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_t                   i_alloc_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output trk_t                   o_alloc_idx,
    output logic [ALLOC_KINDS-1:0] o_can_alloc_normal,
    output logic [ALLOC_KINDS-1:0] o_can_alloc_mu,
    output logic [  NUM_PORTS-1:0] o_port_ok,
    output logic [  NUM_PORTS-1:0] o_port_next_ok,
    input  logic [  TRK_CNT_W-1:0] i_quota,
    input  logic                   i_wdata_done_valid,
    input  trk_t                   i_wdata_done_trk,

    // Snoop filter
    output logic        o_lkp_valid,
    output sf_lkp_req_t o_lkp,
    input  logic        i_lkp_ready,
    input  logic        i_lkp_rsp_valid,
    input  sf_lkp_rsp_t i_lkp_rsp,
    output logic        o_upd_valid,
    output sf_upd_t     o_upd,
    input  logic        i_upd_ready,

    // Snoop engine
    output logic     o_snp_valid,
    output snp_req_t o_snp,
    input  logic     i_snp_ready,
    input  logic     i_snp_rsp_valid,
    input  snp_rsp_t i_snp_rsp,

    // Memory interface
    output logic       o_mem_rd_valid,
    output mem_req_t   o_mem_rd,
    input  logic       i_mem_rd_ready,
    output logic       o_mem_wr_valid,
    output mem_req_t   o_mem_wr,
    input  logic       i_mem_wr_ready,
    input  logic       i_mem_rbeat_valid,
    // Beats of one read arrive in order, so only the last flag is needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_rbeat_t i_mem_rbeat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       i_mem_b_valid,
    input  mem_b_t     i_mem_b,

    // Completions and port events
    output logic                     o_cpl_valid,
    output cpl_t                     o_cpl,
    input  logic                     i_cpl_ready,
    input  logic     [NUM_PORTS-1:0] i_rdone_valid,
    input  trk_ref_t [NUM_PORTS-1:0] i_rdone,
    input  logic     [NUM_PORTS-1:0] i_bdone_valid,
    input  trk_ref_t [NUM_PORTS-1:0] i_bdone,
    input  logic     [  NUM_ACE-1:0] i_rack_valid,
    input  trk_ref_t [  NUM_ACE-1:0] i_rack,
    input  logic     [  NUM_ACE-1:0] i_wack_valid,
    input  trk_ref_t [  NUM_ACE-1:0] i_wack,
    input  logic     [  NUM_ACE-1:0] i_wcancel_valid,
    input  wcancel_t [  NUM_ACE-1:0] i_wcancel,
    input  logic     [  NUM_ACE-1:0] i_mu_bdone_valid,
    input  wcancel_t [  NUM_ACE-1:0] i_mu_bdone,

    // Line buffer, read-data notices and faults
    output logic                      o_lbuf_clear_valid,
    output trk_t                      o_lbuf_clear_trk,
    input  logic     [LBUF_BANKS-1:0] i_lbuf_wr_valid,
    input  lbuf_rd_t [LBUF_BANKS-1:0] i_lbuf_wr,
    output logic     [LBUF_BANKS-1:0] o_note_valid,
    output rd_note_t [LBUF_BANKS-1:0] o_note,
    output logic                      o_flt_valid,
    output flt_t                      o_flt,

    // Requesters with a snoop issued or queued and its result not yet back
    output logic [NUM_ACE-1:0] o_port_wait
);

  // Tracker vectors at the size of this instance
  typedef logic [TRACKERS-1:0] trk_vec_t;

  localparam int CNT_W = TRK_CNT_W + 1;
  localparam int WSLOT_W = $clog2(ACE_WR_SLOTS);

  // Entries that share one registered copy of the lookup decision
  localparam int CMD_GROUP_W = 4;
  localparam int CMD_GROUPS = (TRACKERS + (1 << CMD_GROUP_W) - 1) >> CMD_GROUP_W;

  typedef logic [CMD_GROUPS-1:0] group_vec_t;
  typedef trk_cmd_t [CMD_GROUPS-1:0] group_cmd_t;

  trk_state_t                st              [TRACKERS];
  trk_vec_t                  valid_vec;
  trk_vec_t                  holds_vec;
  trk_vec_t                  tail_vec;
  trk_vec_t                  wait_pred_vec;
  trk_vec_t                  write_open_vec;
  trk_vec_t                  bypass_done_vec;
  trk_vec_t                  lock_vec;
  line_addr_t [TRACKERS-1:0] line_vec;
  sf_way_t    [TRACKERS-1:0] way_vec;
  ace_mask_t  [TRACKERS-1:0] mu_wb_port;
  ace_mask_t  [TRACKERS-1:0] mu_wc_port;
  ace_mask_t  [TRACKERS-1:0] wpend_port;

  // Per-tracker strobes
  trk_alloc_t                alloc_info;
  trk_alloc_t                alloc_entry     [TRACKERS];
  trk_alloc_t                evict_info;
  trk_vec_t                  alloc_sel;
  trk_vec_t                  evict_sel;
  trk_vec_t                  evict_onehot;
  trk_vec_t                  untail;
  trk_vec_t                  untail_alt;
  // Read by the chain checks only
  /* verilator lint_off UNUSEDSIGNAL */
  trk_vec_t                  alt_vec;
  /* verilator lint_on UNUSEDSIGNAL */
  trk_vec_t                  alt_tail_vec;
  line_addr_t [TRACKERS-1:0] alt_line_vec;
  ace_mask_t  [TRACKERS-1:0] wcancel_sel;
  trk_vec_t                  lkp_rsp_sel;
  logic       [CMD_SRCS-1:0] cmd_sel         [TRACKERS];
  trk_cmd_t                  cmd             [CMD_SRCS];
  logic       [CMD_SRCS-1:0] cmd_valid;
  trk_vec_t                  grant_lkp;
  trk_vec_t                  grant_snp;
  trk_vec_t                  grant_rd;
  trk_vec_t                  grant_wr;
  trk_vec_t                  grant_upd;
  trk_vec_t                  grant_cpl;
  trk_vec_t                  grant_retire;
  trk_vec_t                  grant_clr;
  trk_vec_t                  cpl_taken;
  trk_vec_t                  upd_done;
  trk_vec_t                  cpl_direct_sel;
  trk_vec_t                  rbeat_sel;
  trk_vec_t                  mem_b_sel;
  trk_vec_t                  wdata_sel;
  trk_vec_t                  rdone_sel;
  trk_vec_t                  bdone_sel;
  trk_vec_t                  rack_sel;
  trk_vec_t                  wack_sel;
  trk_vec_t                  ahead_sel;
  ace_mask_t                 ahead_wb;
  ace_mask_t                 ahead_wc;
  trk_vec_t                  bypass_start;
  trk_t                      bypass_target;
  trk_vec_t                  bydone_sel;
  ace_mask_t                 bydone_port;
  logic                      bydone_err;
  logic                      bydone_keep;
  trk_vec_t                  bydone_take;

  // Request vectors
  trk_vec_t                  req_lkp;
  trk_vec_t                  req_snp;
  trk_vec_t                  req_rd;
  trk_vec_t                  req_wr;
  trk_vec_t                  req_upd;
  trk_vec_t                  req_cpl;
  trk_vec_t                  req_retire;
  trk_vec_t                  req_clr;
  trk_vec_t                  flt_busy;
  trk_vec_t                  snp_open_vec;
  trk_vec_t                  lkp_apply;
  group_vec_t                lkp_cmd_valid_r;
  group_cmd_t                lkp_cmd_r;
  group_cmd_t                victim_cmd_copy;
  group_cmd_t                snoop_cmd_copy;

  for (genvar t = 0; t < TRACKERS; t++) begin : g_entry
    trk_cmd_t entry_cmd[CMD_SRCS];

    // Take the lookup decision from the registered copy of this group
    assign entry_cmd[CMD_LKP] = lkp_cmd_r[t>>CMD_GROUP_W];
    assign entry_cmd[CMD_VICTIM] = victim_cmd_copy[t>>CMD_GROUP_W];
    assign entry_cmd[CMD_SNOOP] = snoop_cmd_copy[t>>CMD_GROUP_W];

    assign cmd_sel[t][CMD_LKP] = lkp_cmd_valid_r[t>>CMD_GROUP_W] &&
        lkp_cmd_r[t>>CMD_GROUP_W].trk == trk_t'(t);
    assign cmd_sel[t][CMD_VICTIM] = cmd_valid[CMD_VICTIM] && cmd[CMD_VICTIM].trk == trk_t'(t);
    assign cmd_sel[t][CMD_SNOOP] = cmd_valid[CMD_SNOOP] && cmd[CMD_SNOOP].trk == trk_t'(t);

    zci_trk_entry #(
        .TRACKERS(TRACKERS)
    ) u_entry (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_alloc_valid  (alloc_sel[t]),
        .i_alloc        (alloc_entry[t]),
        .i_evict_valid  (evict_sel[t]),
        .i_evict_load   (evict_onehot[t]),
        .i_evict        (evict_info),
        .i_untail       (untail[t]),
        .i_untail_alt   (untail_alt[t]),
        .i_holds        (holds_vec),
        .i_lkp_rsp      (lkp_rsp_sel[t]),
        .i_cmd_valid    (cmd_sel[t]),
        .i_cmd          (entry_cmd),
        .i_grant_lkp    (grant_lkp[t]),
        .i_grant_snp    (grant_snp[t]),
        .i_grant_rd     (grant_rd[t]),
        .i_grant_wr     (grant_wr[t]),
        .i_grant_upd    (grant_upd[t]),
        .i_grant_cpl    (grant_cpl[t]),
        .i_grant_retire (grant_retire[t]),
        .i_grant_clr    (grant_clr[t]),
        .i_cpl_taken    (cpl_taken[t]),
        .i_upd_done     (upd_done[t]),
        .i_cpl_direct   (cpl_direct_sel[t]),
        .i_rbeat        (rbeat_sel[t]),
        .i_rbeat_last   (i_mem_rbeat.last),
        .i_mem_b        (mem_b_sel[t]),
        .i_mem_b_err    (i_mem_b.err),
        .i_wdata_done   (wdata_sel[t]),
        .i_rdone        (rdone_sel[t]),
        .i_bdone        (bdone_sel[t]),
        .i_rack         (rack_sel[t]),
        .i_wack         (wack_sel[t]),
        .i_ahead        (ahead_sel[t]),
        .i_ahead_wb     (ahead_wb),
        .i_ahead_wc     (ahead_wc),
        .i_bypass_start (bypass_start[t]),
        .i_bypass_target(bypass_target),
        .i_bydone       (bydone_sel[t]),
        .i_bydone_port  (bydone_port),
        .i_bydone_err   (bydone_err),
        .i_bydone_keep  (bydone_keep),
        .i_bydone_take  (bydone_take[t]),
        .i_wcancel      (wcancel_sel[t]),
        .o_state        (st[t])
    );

    assign valid_vec[t] = st[t].valid;
    assign holds_vec[t] = st[t].holds;
    assign tail_vec[t] = st[t].valid && st[t].tail;
    assign wait_pred_vec[t] = st[t].wait_pred;
    assign write_open_vec[t] = st[t].write_open;
    assign bypass_done_vec[t] = st[t].bypass_done;
    assign lock_vec[t] = st[t].valid && st[t].lock;
    assign line_vec[t] = st[t].line;
    assign alt_vec[t] = st[t].alt_valid;
    assign alt_tail_vec[t] = st[t].alt_valid && st[t].alt_tail;
    assign alt_line_vec[t] = st[t].alt_line;
    assign way_vec[t] = st[t].lock_way;
    assign mu_wb_port[t] = (st[t].is_mu && st[t].txn != TXN_WRITE_CLEAN) ? port_mask(
        st[t].port
    ) : '0;
    assign mu_wc_port[t] = (st[t].is_mu && st[t].txn == TXN_WRITE_CLEAN) ? port_mask(
        st[t].port
    ) : '0;
    assign wpend_port[t] = st[t].valid ? st[t].wpend_wait : '0;
    assign lkp_apply[t] = cmd_sel[t][CMD_LKP];

    // Hold the next lookup of an eviction tracker while it has a fault event waiting,
    // because its decision hands the tracker to the next victim and the event would
    // then be logged with that victim's line
    assign req_lkp[t] = st[t].valid && st[t].req_lkp && !(st[t].is_evict && flt_busy[t]);

    // Hold the queues of an entry in the cycle it applies a lookup decision, because its
    // state does not show that decision yet and a grant would read the old fields
    assign req_snp[t] = st[t].valid && st[t].req_snp && !lkp_apply[t];
    assign req_rd[t] = st[t].valid && st[t].req_rd && !lkp_apply[t];
    assign req_wr[t] = st[t].valid && st[t].req_wr && !lkp_apply[t];
    assign req_upd[t] = st[t].valid && st[t].req_upd && !lkp_apply[t];
    assign req_cpl[t] = st[t].valid && st[t].req_cpl && !lkp_apply[t];
    assign req_retire[t] = st[t].req_retire && !flt_busy[t] && !lkp_apply[t];
    assign req_clr[t] = st[t].valid && st[t].req_clr;
    assign snp_open_vec[t] = st[t].valid && st[t].snp_open;
  end

  // Allocation and CAM

  line_addr_t alloc_line;
  trk_vec_t   alloc_onehot;
  // Read by the chain checks only
  /* verilator lint_off UNUSEDSIGNAL */
  trk_vec_t   alloc_pred;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       alloc_pred_valid;
  trk_t       alloc_pred_idx;
  logic       alloc_bypass;
  trk_t       alloc_bypass_target;
  logic       alloc_mu;
  logic       alloc_normal;
  // Read by the assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic       evict_free;
  /* verilator lint_on UNUSEDSIGNAL */
  trk_vec_t   snp_match;
  ace_mask_t  snp_record_wb;
  ace_mask_t  snp_record_wc;
  logic       done_set;
  logic       evict_go;
  logic       lkp_direct;

  assign alloc_line = i_alloc_req.addr[ADDR_W-1:LINE_OFS_W];
  assign alloc_mu = txn_is_mem_update(i_alloc_req.txn) && i_alloc_req.port < PORT_W'(NUM_ACE);
  assign alloc_normal = i_alloc_valid && !alloc_mu;

  // Search the tracker lines and pick the free trackers
  zci_trk_cam #(
      .SLICE   (SLICE),
      .TRACKERS(TRACKERS)
  ) u_cam (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (valid_vec),
      .i_lines         (line_vec),
      .i_tail          (tail_vec),
      .i_alt_lines     (alt_line_vec),
      .i_alt_tail      (alt_tail_vec),
      .i_holds         (holds_vec),
      .i_wait_pred     (wait_pred_vec),
      .i_wpend         (wpend_port),
      .i_alloc_valid   (i_alloc_valid),
      .i_alloc_line    (alloc_line),
      .i_alloc_mu      (alloc_mu),
      .i_alloc_port    (i_alloc_req.port),
      .i_alloc_write   (txn_is_write(i_alloc_req.txn)),
      .i_alloc_slot    (i_alloc_req.slot[WSLOT_W-1:0]),
      .o_alloc_onehot  (alloc_onehot),
      .o_alloc_idx     (o_alloc_idx),
      .o_evict_onehot  (evict_onehot),
      .o_evict_free    (evict_free),
      .o_untail        (untail),
      .o_untail_alt    (untail_alt),
      .o_pred          (alloc_pred),
      .o_pred_valid    (alloc_pred_valid),
      .o_pred_idx      (alloc_pred_idx),
      .o_bypass        (alloc_bypass),
      .o_bypass_target (alloc_bypass_target),
      .i_snp_line      (o_snp.addr[ADDR_W-1:LINE_OFS_W]),
      .o_snp_match     (snp_match),
      .o_snp_record_wb (snp_record_wb),
      .o_snp_record_wc (snp_record_wc),
      .i_done_set      (done_set),
      .i_done_port     (o_cpl.port[1:0]),
      .i_done_slot     (o_cpl.slot[WSLOT_W-1:0]),
      .i_done_line     (st[o_cpl.trk].line),
      .i_done_wc       (st[o_cpl.trk].txn == TXN_WRITE_CLEAN),
      .i_mu_bdone_valid(i_mu_bdone_valid),
      .i_mu_bdone      (i_mu_bdone),
      .i_wcancel_valid (i_wcancel_valid),
      .i_wcancel       (i_wcancel),
      .o_wcancel_sel   (wcancel_sel)
  );

  always_comb begin
    alloc_info               = '0;
    alloc_info.txn           = i_alloc_req.txn;
    alloc_info.line          = alloc_line;
    alloc_info.port          = i_alloc_req.port;
    alloc_info.slot          = i_alloc_req.slot;
    alloc_info.id            = i_alloc_req.id;
    alloc_info.prot          = i_alloc_req.prot;
    alloc_info.excl          = i_alloc_req.excl;
    alloc_info.full_line     = i_alloc_req.full_line;
    alloc_info.pred_valid    = alloc_pred_valid;
    alloc_info.pred          = alloc_pred_idx;
    alloc_info.bypass        = alloc_bypass;
    alloc_info.bypass_target = alloc_bypass_target;
    alloc_info.lkp_direct    = lkp_direct;
  end

  assign alloc_sel = i_alloc_valid ? alloc_onehot : '0;

  // Give each entry its own copy of the late CAM flags, masked by its free pick, so that
  // a flag drives one gate per entry and not every use inside every entry. An entry reads
  // them only when it is allocated, which the mask never changes.
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      alloc_entry[t]            = alloc_info;
      alloc_entry[t].bypass     = alloc_info.bypass && alloc_onehot[t];
      alloc_entry[t].pred_valid = alloc_info.pred_valid && alloc_onehot[t];
      alloc_entry[t].lkp_direct = alloc_info.lkp_direct && alloc_onehot[t];
    end
  end

  // Allocation accounting

  logic [    CNT_W-1:0]            free_cnt_r;
  logic [    CNT_W-1:0]            evict_cnt_r;
  logic [    CNT_W-1:0]            mu_cnt_r;
  logic [NUM_PORTS-1:0][CNT_W-1:0] port_cnt_r;
  logic [    CNT_W-1:0]            free_cnt_nxt;
  logic [    CNT_W-1:0]            evict_cnt_nxt;
  logic [    CNT_W-1:0]            mu_cnt_nxt;
  logic [NUM_PORTS-1:0][CNT_W-1:0] port_cnt_nxt;
  logic                            retire_valid;
  trk_t                            retire_trk;
  logic                            victim_pending;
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
  logic                            quota_changed;
  int                              normal_reserve_mu;

  // Keep the eviction and memory-update reserves out of reach of normal requests.
  // The checks are computed a cycle early from the counts after this cycle's
  // allocation and victim, without the retirement of this cycle, which only frees.
  // The outputs give the check for each kind of allocation that the arbiter may
  // have in flight, selected only by the registered victim flag, because the
  // arbiter selects among them with its own copy of the allocation register.
  always_comb begin
    mu_after = int'(mu_cnt_r) + int'(i_alloc_valid && alloc_mu);
    free_after = int'(free_cnt_r) - int'(i_alloc_valid) - int'(victim_pending);
    reserve_evict = (int'(evict_cnt_r) < RESERVE_EVICT) ? RESERVE_EVICT - int'(evict_cnt_r) : 0;
    reserve_mu = (mu_after < RESERVE_MU) ? RESERVE_MU - mu_after : 0;
    normal_reserve_mu = (mu_after + 1 < RESERVE_MU) ? RESERVE_MU - mu_after - 1 : 0;

    // Select by the victim of this cycle
    o_can_alloc_normal[ALLOC_NONE] = victim_pending ? normal_ok_r[1] : normal_ok_r[0];
    o_can_alloc_normal[ALLOC_NORMAL] = victim_pending ? normal_ok_r[2] : normal_ok_r[1];
    o_can_alloc_normal[ALLOC_MU] = victim_pending ? normal_mu_ok_r[2] : normal_mu_ok_r[1];
    o_can_alloc_mu[ALLOC_NONE] = victim_pending ? mu_ok_r[1] : mu_ok_r[0];
    o_can_alloc_mu[ALLOC_NORMAL] = victim_pending ? mu_ok_r[2] : mu_ok_r[1];
    o_can_alloc_mu[ALLOC_MU] = o_can_alloc_mu[ALLOC_NORMAL];

    // Hold every port for the cycle in which a new QUOTA takes effect, because the
    // flops still hold the checks made against the old value, which can be higher.
    quota_changed = i_quota != quota_r;
    o_port_ok = quota_changed ? '0 : port_ok_r;
    o_port_next_ok = quota_changed ? '0 : port_next_ok_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      normal_ok_r    <= '0;
      normal_mu_ok_r <= '0;
      mu_ok_r        <= '0;
      port_ok_r      <= '0;
      port_next_ok_r <= '0;
      quota_r        <= '0;
    end else begin
      quota_r <= i_quota;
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
            int'(alloc_normal && i_alloc_req.port == port_t'(p)) < int'(i_quota);
        port_next_ok_r[p] <= int'(port_cnt_r[p]) +
            int'(alloc_normal && i_alloc_req.port == port_t'(p)) + 1 < int'(i_quota);
      end
    end
  end

`ifndef SYNTHESIS
  logic                 can_normal;
  logic                 can_mu;
  logic [NUM_PORTS-1:0] port_ok;

  // Select the checks as the arbiter does
  always_comb begin
    logic [1:0] kind;
    kind = 2'(!i_alloc_valid ? ALLOC_NONE : alloc_mu ? ALLOC_MU : ALLOC_NORMAL);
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
        i_quota
    ) |-> int'(port_cnt_r[p]) + int'(alloc_normal && i_alloc_req.port == port_t'(p)) <
        int'(i_quota));
  end
`endif

  // Count trackers by class
  always_comb begin
    free_cnt_nxt  = free_cnt_r - CNT_W'(i_alloc_valid) - CNT_W'(evict_go);
    evict_cnt_nxt = evict_cnt_r + CNT_W'(evict_go);
    mu_cnt_nxt    = mu_cnt_r + CNT_W'(i_alloc_valid && alloc_mu);
    port_cnt_nxt  = port_cnt_r;
    if (alloc_normal) port_cnt_nxt[i_alloc_req.port] = port_cnt_r[i_alloc_req.port] + CNT_W'(1);
    if (retire_valid) begin
      free_cnt_nxt = free_cnt_nxt + CNT_W'(1);
      if (st[retire_trk].is_evict) evict_cnt_nxt = evict_cnt_nxt - CNT_W'(1);
      else if (st[retire_trk].is_mu) mu_cnt_nxt = mu_cnt_nxt - CNT_W'(1);
      else port_cnt_nxt[st[retire_trk].port] = port_cnt_nxt[st[retire_trk].port] - CNT_W'(1);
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

  // Lookup issue

  lkp_info_t               pick_r;
  lkp_info_t               pick_nxt;
  trk_vec_t                lkp_pick_grant;
  logic                    lkp_load;
  logic                    pick_load;
  lkp_info_t               lkp_src;
  logic      [SF_WAYS-1:0] lkp_src_mask;
  lkp_info_t               lkp_r;
  lkp_info_t               lkp_nxt;
  lkp_info_t               a1_r;
  lkp_info_t               a2_r;
  lkp_info_t               a3_r;
  logic      [SF_WAYS-1:0] a3_locks_r;
  logic                    a3_excl_pass_r;
  logic                    excl_pass;

  assign lkp_load  = !lkp_r.valid || i_lkp_ready;
  assign pick_load = !pick_r.valid || lkp_load;

  // Stage a replay or chain-head lookup one cycle ahead of the filter request
  zci_rr_pick #(
      .N(TRACKERS)
  ) u_pick_lkp (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (req_lkp),
      .i_advance(pick_load),
      .o_grant  (lkp_pick_grant)
  );

  assign grant_lkp = pick_load ? lkp_pick_grant : '0;

  always_comb begin
    trk_t index;
    index    = trk_index(lkp_pick_grant);
    pick_nxt = pick_r;
    if (pick_load) begin
      pick_nxt.valid     = |lkp_pick_grant;
      pick_nxt.trk       = index;
      pick_nxt.txn       = st[index].txn;
      pick_nxt.line      = st[index].line;
      pick_nxt.port      = st[index].port;
      pick_nxt.id        = st[index].id;
      pick_nxt.excl      = st[index].excl;
      pick_nxt.full_line = st[index].full_line;
      pick_nxt.sent_mask = st[index].avoid;
    end
  end

  // Send a staged lookup first, else the allocation of this cycle
  always_comb begin
    lkp_src    = '0;
    lkp_direct = 1'b0;
    if (pick_r.valid) begin
      lkp_src = pick_r;
    end else if (i_alloc_valid) begin
      lkp_src.valid     = 1'b1;
      lkp_src.trk       = o_alloc_idx;
      lkp_src.txn       = i_alloc_req.txn;
      lkp_src.line      = alloc_line;
      lkp_src.port      = i_alloc_req.port;
      lkp_src.id        = i_alloc_req.id;
      lkp_src.excl      = i_alloc_req.excl;
      lkp_src.full_line = i_alloc_req.full_line;
      lkp_direct        = lkp_load;
    end
    lkp_src_mask = lkp_src.sent_mask |
        set_locks(lock_vec, line_vec, way_vec, line_set(lkp_src.line));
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
    a3_locks_r <= set_locks(lock_vec, line_vec, way_vec, line_set(a2_r.line));
    a3_excl_pass_r <= excl_pass;
  end

  assign o_lkp_valid     = lkp_r.valid;
  assign o_lkp.trk       = lkp_r.trk;
  assign o_lkp.line      = lkp_r.line;
  assign o_lkp.lock_mask = lkp_r.sent_mask;

  // Lookup decision and victim check
  logic      evict_room;
  logic      lkp_dropped;
  logic      rd_direct_ok;
  logic      snp_direct_ok;
  logic      cpl_direct_ok;
  flt_note_t flt_lkp;
  flt_note_t flt_snp;
  logic      mon_set;
  logic      mon_clr;

  assign lkp_rsp_sel = i_lkp_rsp_valid ? trk_vec_t'(1) << i_lkp_rsp.trk : '0;
  assign lkp_dropped = st[a3_r.trk].wait_pred || st[a3_r.trk].bypass;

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

  assign evict_room = !i_alloc_valid ? evict_room_kind[ALLOC_NONE] :
      alloc_mu ? evict_room_kind[ALLOC_MU] : evict_room_kind[ALLOC_NORMAL];

  assign evict_sel = evict_go ? evict_onehot : '0;

  zci_trk_decide #(
      .SLICE   (SLICE),
      .TRACKERS(TRACKERS)
  ) u_decide (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_lkp_rsp_valid   (i_lkp_rsp_valid),
      .i_lkp_rsp         (i_lkp_rsp),
      .i_lkp             (a3_r),
      .i_locks           (a3_locks_r),
      .i_dropped         (lkp_dropped),
      .i_excl_pass       (a3_excl_pass_r),
      .i_valid           (valid_vec),
      .i_lines           (line_vec),
      .i_lock            (lock_vec),
      .i_ways            (way_vec),
      .i_alloc_valid     (i_alloc_valid),
      .i_alloc_line      (alloc_line),
      .i_evict_room      (evict_room),
      .i_rd_direct_ok    (rd_direct_ok),
      .i_snp_direct_ok   (snp_direct_ok),
      .o_lkp_cmd_valid   (cmd_valid[CMD_LKP]),
      .o_lkp_cmd         (cmd[CMD_LKP]),
      .o_victim_cmd_valid(cmd_valid[CMD_VICTIM]),
      .o_victim_cmd      (cmd[CMD_VICTIM]),
      .o_victim_pending  (victim_pending),
      .o_evict_go        (evict_go),
      .o_evict           (evict_info),
      .o_flt             (flt_lkp),
      .o_mon_set         (mon_set),
      .o_mon_clr         (mon_clr)
  );

  // Give each group of entries its own copy of the victim decision, cleared outside the
  // group like the registered lookup copies. The decision depends on this cycle's
  // allocation, so one net of it into all 64 entries is too slow for the cycle.
  always_comb begin
    for (int g = 0; g < CMD_GROUPS; g++) begin
      victim_cmd_copy[g] = ((cmd[CMD_VICTIM].trk >> CMD_GROUP_W) == trk_t'(g)) ?
          cmd[CMD_VICTIM] : '0;
    end
  end

  // Register the lookup decision before it reaches the entries, one copy per group of
  // entries. A copy is cleared outside its own group so that synthesis cannot merge the
  // copies back into one net of fanout 64. The direct memory read and snoop still leave
  // from the decision itself, and the entries apply it in the next cycle.
  logic  lkp_cmd_snoop_r;
  port_t lkp_cmd_port_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lkp_cmd_valid_r <= '0;
      lkp_cmd_snoop_r <= 1'b0;
    end else begin
      for (int g = 0; g < CMD_GROUPS; g++) begin
        lkp_cmd_valid_r[g] <= cmd_valid[CMD_LKP] && (cmd[CMD_LKP].trk >> CMD_GROUP_W) == trk_t'(g);
      end
      lkp_cmd_snoop_r <= cmd_valid[CMD_LKP] && cmd[CMD_LKP].snoop;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < CMD_GROUPS; g++) begin
      lkp_cmd_r[g] <= ((cmd[CMD_LKP].trk >> CMD_GROUP_W) == trk_t'(g)) ? cmd[CMD_LKP] : '0;
    end
    lkp_cmd_port_r <= a3_r.port;
  end

  // Snoop results
  zci_trk_snoop #(
      .TRACKERS(TRACKERS)
  ) u_snoop (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_snp_rsp_valid(i_snp_rsp_valid),
      .i_snp_rsp      (i_snp_rsp),
      .i_state        (st),
      .i_cpl_direct_ok(cpl_direct_ok),
      .o_cmd_valid    (cmd_valid[CMD_SNOOP]),
      .o_cmd          (cmd[CMD_SNOOP]),
      .o_flt          (flt_snp),
      .o_bypass_start (bypass_start),
      .o_bypass_target(bypass_target),
      .o_bydone_sel   (bydone_sel),
      .o_bydone_port  (bydone_port),
      .o_bydone_err   (bydone_err),
      .o_bydone_keep  (bydone_keep),
      .o_bydone_take  (bydone_take)
  );

  // Give each group of entries its own copy of the snoop result decision, as for the victim
  // decision, because it comes from the state of the tracker it names
  always_comb begin
    for (int g = 0; g < CMD_GROUPS; g++) begin
      snoop_cmd_copy[g] = ((cmd[CMD_SNOOP].trk >> CMD_GROUP_W) == trk_t'(g)) ? cmd[CMD_SNOOP] : '0;
    end
  end

  // Requests towards the other units
  zci_trk_issue #(
      .TRACKERS(TRACKERS)
  ) u_issue (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_state           (st),
      .i_req_snp         (req_snp),
      .i_req_rd          (req_rd),
      .i_req_wr          (req_wr),
      .i_req_upd         (req_upd),
      .i_req_cpl         (req_cpl),
      .i_req_retire      (req_retire),
      .i_handover_valid  (cmd_valid[CMD_VICTIM] && cmd[CMD_VICTIM].handover),
      .i_handover_trk    (cmd[CMD_VICTIM].trk),
      .o_grant_snp       (grant_snp),
      .o_grant_rd        (grant_rd),
      .o_grant_wr        (grant_wr),
      .o_grant_upd       (grant_upd),
      .o_grant_cpl       (grant_cpl),
      .o_grant_retire    (grant_retire),
      .o_retire_valid    (retire_valid),
      .o_retire_trk      (retire_trk),
      .o_upd_done        (upd_done),
      .o_cpl_taken       (cpl_taken),
      .i_lkp_cmd_valid   (cmd_valid[CMD_LKP]),
      .i_lkp_cmd         (cmd[CMD_LKP]),
      .i_lkp             (a3_r),
      .i_snp_cmd_valid   (cmd_valid[CMD_SNOOP]),
      .i_snp_cmd         (cmd[CMD_SNOOP]),
      .i_mem_rbeat_valid (i_mem_rbeat_valid),
      .i_mem_rbeat       (i_mem_rbeat),
      .o_rd_direct_ok    (rd_direct_ok),
      .o_snp_direct_ok   (snp_direct_ok),
      .o_cpl_direct_ok   (cpl_direct_ok),
      .o_cpl_direct_sel  (cpl_direct_sel),
      .o_snp_valid       (o_snp_valid),
      .o_snp             (o_snp),
      .i_snp_ready       (i_snp_ready),
      .o_mem_rd_valid    (o_mem_rd_valid),
      .o_mem_rd          (o_mem_rd),
      .i_mem_rd_ready    (i_mem_rd_ready),
      .o_mem_wr_valid    (o_mem_wr_valid),
      .o_mem_wr          (o_mem_wr),
      .i_mem_wr_ready    (i_mem_wr_ready),
      .o_upd_valid       (o_upd_valid),
      .o_upd             (o_upd),
      .i_upd_ready       (i_upd_ready),
      .o_cpl_valid       (o_cpl_valid),
      .o_cpl             (o_cpl),
      .i_cpl_ready       (i_cpl_ready),
      .o_lbuf_clear_valid(o_lbuf_clear_valid),
      .o_lbuf_clear_trk  (o_lbuf_clear_trk)
  );

  // Memory-update writes past their completion, recorded in the CAM
  assign done_set = o_cpl_valid && i_cpl_ready && st[o_cpl.trk].is_mu;

  // Note the write-backs of the snooped line that were released ahead of the snooping
  // tracker and whose B the port has not yet taken. A write-pending answer for such a
  // port refers to a write that is already in memory, so the tracker must not wait on it.
  // A finished bypassing write still holds the line while it waits for its predecessor,
  // and it is counted too, because it will never bypass again. A live tracker counts only
  // until its completion is taken. From then on its record stands for it, and only the
  // record is dropped at the port's B, after which the port may already have a newer write.
  always_comb begin
    trk_vec_t ahead;
    ahead = snp_match & (~holds_vec | bypass_done_vec) & write_open_vec;
    ahead_wb = '0;
    ahead_wc = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (ahead[t]) begin
        ahead_wb = ahead_wb | mu_wb_port[t];
        ahead_wc = ahead_wc | mu_wc_port[t];
      end
    end
    ahead_wb  = ahead_wb | snp_record_wb;
    ahead_wc  = ahead_wc | snp_record_wc;
    ahead_sel = (o_snp_valid && i_snp_ready) ? trk_vec_t'(1) << o_snp.trk : '0;
  end

  // Exclusive monitors

  // The check is made one cycle before the decision, and a set or clear reaches the monitors
  // one cycle after its decision. Both are safe because the next tracker of the same line
  // starts only after this one has released it, and its lookup then takes at least seven
  // cycles to reach the decision. Against other lines a set or clear lands up to two cycles
  // late, which is still before any response of that decision reaches its port.
  logic       mon_set_r;
  port_t      mon_set_port_r;
  id_t        mon_set_id_r;
  line_addr_t mon_set_line_r;
  logic       mon_clr_r;
  line_addr_t mon_clr_line_r;
  logic       bypass_clr_r;
  line_addr_t bypass_clr_line_r;
  trk_vec_t   pick_clr;
  trk_vec_t   grant_clr_r;
  trk_vec_t   clr_open;
  line_addr_t clr_line;

  zci_excl u_excl (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_chk_port        (a2_r.port),
      .i_chk_id          (a2_r.id),
      .i_chk_line        (a2_r.line),
      .o_chk_pass        (excl_pass),
      .i_set_valid       (mon_set_r),
      .i_set_port        (mon_set_port_r),
      .i_set_id          (mon_set_id_r),
      .i_set_line        (mon_set_line_r),
      .i_clr_valid       (mon_clr_r),
      .i_clr_line        (mon_clr_line_r),
      .i_bypass_clr_valid(bypass_clr_r),
      .i_bypass_clr_line (bypass_clr_line_r)
  );

  // Take the clear of one bypassing write in every cycle, on a clear port of its own, so
  // that decision clears in every cycle cannot hold it. The waiting tracker does not see
  // the write end before the clear is taken, so the line is not released to a later
  // exclusive write while its monitors still stand.
  // The pick loads the monitors' clear register directly, and its grant reaches the tracker
  // one cycle later from a register, so the tracker still requests in that cycle and is left
  // out of the pick to avoid a second clear.
  assign clr_open = req_clr & ~grant_clr_r;

  zci_rr_pick #(
      .N(TRACKERS)
  ) u_pick_clr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (clr_open),
      .i_advance(1'b1),
      .o_grant  (pick_clr)
  );

  assign grant_clr = grant_clr_r;

  // Select the line of the picked tracker, one OR tree per address bit
  always_comb begin
    trk_vec_t has_bit;
    for (int b = 0; b < LINE_ADDR_W; b++) begin
      for (int t = 0; t < TRACKERS; t++) has_bit[t] = line_vec[t][b];
      clr_line[b] = |(pick_clr & has_bit);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mon_set_r    <= 1'b0;
      mon_clr_r    <= 1'b0;
      bypass_clr_r <= 1'b0;
      grant_clr_r  <= '0;
    end else begin
      mon_set_r    <= mon_set;
      mon_clr_r    <= mon_clr;
      bypass_clr_r <= pick_clr != '0;
      grant_clr_r  <= pick_clr;
    end
  end

  always_ff @(posedge i_clk) begin
    mon_set_port_r    <= a3_r.port;
    mon_set_id_r      <= a3_r.id;
    mon_set_line_r    <= a3_r.line;
    mon_clr_line_r    <= a3_r.line;
    bypass_clr_line_r <= clr_line;
  end

  // Requesters waiting for snoops
  logic [NUM_ACE-1:0] port_wait_r;
  logic [NUM_ACE-1:0] port_wait_nxt;

  always_comb begin
    port_wait_nxt = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (snp_open_vec[t]) port_wait_nxt = port_wait_nxt | port_mask(st[t].port);
    end

    // Count a snoop decided in the previous cycle, which its entry does not show yet
    if (lkp_cmd_snoop_r) port_wait_nxt = port_wait_nxt | port_mask(lkp_cmd_port_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) port_wait_r <= '0;
    else port_wait_r <= port_wait_nxt;
  end

  assign o_port_wait = port_wait_r;


  // Fault events
  zci_trk_flt #(
      .SLICE   (SLICE),
      .TRACKERS(TRACKERS)
  ) u_flt (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_lkp            (flt_lkp),
      .i_snp            (flt_snp),
      .i_snp_rsp_valid  (i_snp_rsp_valid),
      .i_snp_rsp        (i_snp_rsp),
      .i_mem_rbeat_valid(i_mem_rbeat_valid),
      .i_mem_rbeat      (i_mem_rbeat),
      .i_mem_b_valid    (i_mem_b_valid),
      .i_mem_b          (i_mem_b),
      .i_state          (st),
      .o_busy           (flt_busy),
      .o_flt_valid      (o_flt_valid),
      .o_flt            (o_flt)
  );

  // Notices of line buffer beats written for reads
  zci_trk_note #(
      .TRACKERS(TRACKERS)
  ) u_note (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_state     (st),
      .i_alloc     (alloc_sel | evict_sel),
      .i_rdone     (rdone_sel),
      .i_wr_valid  (i_lbuf_wr_valid),
      .i_wr        (i_lbuf_wr),
      .o_note_valid(o_note_valid),
      .o_note      (o_note)
  );

  // Events from the other units

  always_comb begin
    rbeat_sel = i_mem_rbeat_valid ? trk_vec_t'(1) << i_mem_rbeat.trk : '0;
    mem_b_sel = i_mem_b_valid ? trk_vec_t'(1) << i_mem_b.trk : '0;
    wdata_sel = i_wdata_done_valid ? trk_vec_t'(1) << i_wdata_done_trk : '0;
    rdone_sel = '0;
    bdone_sel = '0;
    rack_sel  = '0;
    wack_sel  = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_rdone_valid[p] && i_rdone[p].slice == 1'(SLICE)) rdone_sel[i_rdone[p].trk] = 1'b1;
      if (i_bdone_valid[p] && i_bdone[p].slice == 1'(SLICE)) bdone_sel[i_bdone[p].trk] = 1'b1;
    end
    for (int p = 0; p < NUM_ACE; p++) begin
      if (i_rack_valid[p] && i_rack[p].slice == 1'(SLICE)) rack_sel[i_rack[p].trk] = 1'b1;
      if (i_wack_valid[p] && i_wack[p].slice == 1'(SLICE)) wack_sel[i_wack[p].trk] = 1'b1;
    end
  end

  // Assertions

`ifndef SYNTHESIS
  // Every tracker retires within this many cycles, which covers the default snoop and
  // RACK/WACK timeouts of 4,096 cycles several times over.
  localparam int AGE_LIMIT = 100000;

  logic [TRACKERS-1:0][$clog2(AGE_LIMIT+1)-1:0] age_r;
  logic                                         lkp_sent;

  // A bypassing write's monitor clear is taken within this many cycles of its request,
  // because the round-robin pick grants one waiting clear in every cycle. The clear is
  // taken when the pick loads the monitors' clear register.
  localparam int CLEAR_WAIT_LIMIT = NUM_TRK;

  logic [NUM_TRK-1:0][$clog2(CLEAR_WAIT_LIMIT+1)-1:0] clr_wait_r;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TRK; t++) begin
      if (!i_rst_n || !clr_open[t] || pick_clr[t]) clr_wait_r[t] <= '0;
      else if (clr_wait_r[t] != '1) clr_wait_r[t] <= clr_wait_r[t] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < TRACKERS; t++) begin
      if (!i_rst_n || !valid_vec[t]) age_r[t] <= '0;
      else if (age_r[t] != '1) age_r[t] <= age_r[t] + 1'b1;
    end
  end

  assign lkp_sent = lkp_r.valid && i_lkp_ready;

  a_snoop_in_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_snp_valid |-> o_snp.addr[SLICE_BIT] == 1'(SLICE));
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> valid_vec != '1);
  a_alloc_normal_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !can_normal |=> !alloc_normal);
  a_alloc_mu_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !can_mu |=> !(i_alloc_valid && alloc_mu));
  a_evict_room_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   evict_room == (evict_free && int'(free_cnt_r) - int'(i_alloc_valid) >
                   ((mu_after < RESERVE_MU) ? RESERVE_MU - mu_after : 0)));
  a_evict_room_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) evict_room |-> evict_free);
  for (genvar t = 0; t < TRACKERS; t++) begin : g_age
    a_retire_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(age_r[t]) < AGE_LIMIT);
  end
  a_lkp_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_lkp_rsp_valid == a3_r.valid && (!i_lkp_rsp_valid || i_lkp_rsp.trk == a3_r.trk));
  a_lkp_three_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lkp_sent |-> ##3 i_lkp_rsp_valid);
  a_one_cpl_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {|grant_cpl, |cpl_direct_sel, cmd_valid[CMD_SNOOP] && cmd[CMD_SNOOP].cpl_direct}
  ));
  a_monitor_set_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   mon_set |-> a3_r.excl && a3_r.txn inside {TXN_READ_NO_SNOOP, TXN_READ_ONCE});
  for (genvar t = 0; t < NUM_TRK; t++) begin : g_clear_wait
    a_monitor_clear_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     int'(clr_wait_r[t]) < CLEAR_WAIT_LIMIT);
  end
  a_clear_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant_clr_r & ~req_clr) == '0);
  a_clear_pick_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pick_clr & grant_clr_r) == '0);
  a_clear_grant_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   bypass_clr_r |-> bypass_clr_line_r == line_vec[trk_index(
      grant_clr_r
  )]);

  // Entry that applies a lookup decision one cycle after it was made
  logic    lkp_cmd_lock_r;
  sf_way_t lkp_cmd_way_r;
  sf_set_t lkp_cmd_set_r;

  always_ff @(posedge i_clk) begin
    lkp_cmd_lock_r <= i_rst_n && cmd_valid[CMD_LKP] && cmd[CMD_LKP].lock;
    lkp_cmd_way_r  <= cmd[CMD_LKP].way;
    lkp_cmd_set_r  <= line_set(a3_r.line);
  end

  for (genvar t = 0; t < TRACKERS; t++) begin : g_victim_copy
    a_victim_copy_equal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     cmd_sel[t][CMD_VICTIM] |-> victim_cmd_copy[t>>CMD_GROUP_W] == cmd[CMD_VICTIM]);
    a_snoop_copy_equal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     cmd_sel[t][CMD_SNOOP] |-> snoop_cmd_copy[t>>CMD_GROUP_W] == cmd[CMD_SNOOP]);
  end
  a_lkp_cmd_one_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lkp_cmd_valid_r));
  a_lkp_apply_no_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lkp_apply & (req_lkp | grant_lkp)) == '0);
  a_lkp_apply_no_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (lkp_apply & (grant_snp | grant_rd | grant_wr | grant_upd | grant_cpl |
                                 grant_retire)) == '0);
  a_lkp_apply_no_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (lkp_apply & (rbeat_sel | cpl_direct_sel | bypass_start | alloc_sel | evict_sel)) == '0);
  a_lkp_apply_no_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(cmd_valid[CMD_SNOOP] && lkp_apply[cmd[CMD_SNOOP].trk]) &&
                   !(cmd_valid[CMD_VICTIM] && lkp_apply[cmd[CMD_VICTIM].trk]));
  a_record_after_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   done_set |-> o_cpl.port < PORT_W'(NUM_ACE) && o_cpl.slot < SLOT_W'(ACE_WR_SLOTS));
  for (genvar t = 0; t < TRACKERS; t++) begin : g_record
    a_record_replaces_tracker :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     done_set && o_cpl.trk == trk_t'(t) |=> !write_open_vec[t]);
  end
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(free_cnt_r) == TRACKERS - $countones(
      valid_vec
  ));

  // Line chains, also proved on a small tracker by the formal harness

  // Keep the allocation order of the live trackers, older_r[i][j] when i came first
  trk_vec_t   [TRACKERS-1:0] older_r;
  trk_vec_t                  fresh;
  trk_vec_t                  holds_prev_r;
  trk_vec_t                  head_prev_r;
  logic                      victim_take;
  line_addr_t                victim_line;
  sf_way_t                   victim_way;

  function automatic logic chain_member(int k, line_addr_t query);
    return valid_vec[k] && (line_vec[k] == query || (alt_vec[k] && alt_line_vec[k] == query));
  endfunction

  function automatic logic chain_share(int i, int j);
    return chain_member(i, line_vec[j]) || (alt_vec[j] && chain_member(i, alt_line_vec[j]));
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
      if (i != k && valid_vec[i] && holds_vec[i] && older_r[i][k] && chain_share(i, k)) begin
        result = 1'b1;
      end
    end
    return result;
  endfunction

  assign fresh       = alloc_sel | evict_sel;
  assign victim_take = evict_go || (cmd_valid[CMD_VICTIM] && cmd[CMD_VICTIM].handover);
  assign victim_line = evict_info.line;
  assign victim_way  = cmd[CMD_VICTIM].way;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < TRACKERS; j++) begin
      if (fresh[j]) begin
        for (int i = 0; i < TRACKERS; i++) begin
          older_r[i][j] <= i != j && valid_vec[i];
          older_r[j][i] <= 1'b0;
        end
      end
      holds_prev_r[j] <= i_rst_n && valid_vec[j] && holds_vec[j];
      head_prev_r[j]  <= !wait_pred_vec[j] && !chain_older_holder(j);
    end
  end

  for (genvar i = 0; i < TRACKERS; i++) begin : g_chain
    for (genvar j = i + 1; j < TRACKERS; j++) begin : g_pair
      a_one_owner :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       !(valid_vec[i] && holds_vec[i] && !wait_pred_vec[i] && valid_vec[j] &&
                         holds_vec[j] && !wait_pred_vec[j] && chain_share(
          i, j
      )));
    end
    a_waits_behind_holder :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(valid_vec[i] && chain_older_holder(
        i
    )) || (holds_vec[i] && wait_pred_vec[i]));
    a_release_at_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !(holds_prev_r[i] && !(valid_vec[i] && holds_vec[i]) && !fresh[i]) ||
                     head_prev_r[i]);
    a_link_youngest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !i_alloc_valid || alloc_pred[i] == (holds_vec[i] && chain_youngest(
        i, alloc_line
    )));
    a_victim_untracked_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !victim_take || !chain_member(
        i, victim_line
    ));
    a_victim_way_unlocked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !victim_take || !(lock_vec[i] && line_set(
        line_vec[i]
    ) == line_set(
        victim_line
    ) && way_vec[i] == victim_way));
  end
  a_victim_not_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !victim_take || !(i_alloc_valid && alloc_line == victim_line));
  a_lkp_apply_lock_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   victim_take |-> !(lkp_cmd_lock_r && lkp_cmd_set_r == line_set(
      victim_line
  ) && lkp_cmd_way_r == victim_way));

  // Way locks
  for (genvar i = 0; i < TRACKERS; i++) begin : g_lock
    for (genvar j = i + 1; j < TRACKERS; j++) begin : g_pair
      a_one_lock_per_way :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       !(lock_vec[i] && lock_vec[j] && way_vec[i] == way_vec[j] &&
                         line_set(
          line_vec[i]
      ) == line_set(
          line_vec[j]
      )));
    end
  end
`endif

endmodule
