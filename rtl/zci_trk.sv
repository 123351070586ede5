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

  localparam int WSLOT_W = $clog2(ACE_WR_SLOTS);
  localparam int CMD_GROUPS = (TRACKERS + (1 << CMD_GROUP_W) - 1) >> CMD_GROUP_W;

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
  ace_mask_t  [TRACKERS-1:0] wpend_port;

  // Per-tracker strobes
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
  group_cmd_t                lkp_cmd_copy;
  group_cmd_t                victim_cmd_copy;
  group_cmd_t                snoop_cmd_copy;

  for (genvar t = 0; t < TRACKERS; t++) begin : g_entry
    trk_cmd_t entry_cmd[CMD_SRCS];

    // Take the decisions from the copies of this group
    assign entry_cmd[CMD_LKP] = lkp_cmd_copy[t>>CMD_GROUP_W];
    assign entry_cmd[CMD_VICTIM] = victim_cmd_copy[t>>CMD_GROUP_W];
    assign entry_cmd[CMD_SNOOP] = snoop_cmd_copy[t>>CMD_GROUP_W];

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

  // Free-tracker picks by group of eight
  typedef logic [(TRACKERS+7)/8-1:0] pick_vec_t;

  line_addr_t alloc_line;
  trk_vec_t   alloc_onehot;
  pick_vec_t  alloc_group;
  pick_vec_t  evict_group;
  // Read by the chain checks only
  /* verilator lint_off UNUSEDSIGNAL */
  trk_vec_t   alloc_pred;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       alloc_pred_valid;
  trk_t       alloc_pred_idx;
  logic       alloc_bypass;
  trk_t       alloc_bypass_target;
  logic       alloc_mu;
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
  assign alloc_mu   = txn_is_mem_update(i_alloc_req.txn) && i_alloc_req.port < PORT_W'(NUM_ACE);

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
      .i_evict_go      (evict_go),
      .i_retire        (grant_retire),
      .o_alloc_onehot  (alloc_onehot),
      .o_alloc_group   (alloc_group),
      .o_alloc_idx     (o_alloc_idx),
      .o_evict_onehot  (evict_onehot),
      .o_evict_group   (evict_group),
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

  // Allocation and its accounting
  logic retire_valid;
  trk_t retire_trk;
  logic victim_pending;
  logic evict_room;

  zci_trk_alloc #(
      .TRACKERS     (TRACKERS),
      .RESERVE_MU   (RESERVE_MU),
      .RESERVE_EVICT(RESERVE_EVICT)
  ) u_alloc (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc_valid     (i_alloc_valid),
      .i_alloc_req       (i_alloc_req),
      .i_alloc_line      (alloc_line),
      .i_alloc_mu        (alloc_mu),
      .i_alloc_onehot    (alloc_onehot),
      .i_alloc_group     (alloc_group),
      .i_pred_valid      (alloc_pred_valid),
      .i_pred            (alloc_pred_idx),
      .i_bypass          (alloc_bypass),
      .i_bypass_target   (alloc_bypass_target),
      .i_lkp_direct      (lkp_direct),
      .o_alloc_sel       (alloc_sel),
      .o_alloc_entry     (alloc_entry),
      .i_victim_pending  (victim_pending),
      .i_evict_go        (evict_go),
      .i_evict_onehot    (evict_onehot),
      .i_evict_group     (evict_group),
      .o_evict_sel       (evict_sel),
      .i_retire_valid    (retire_valid),
      .i_retire_evict    (st[retire_trk].is_evict),
      .i_retire_mu       (st[retire_trk].is_mu),
      .i_retire_port     (st[retire_trk].port),
      .i_quota           (i_quota),
      .o_can_alloc_normal(o_can_alloc_normal),
      .o_can_alloc_mu    (o_can_alloc_mu),
      .o_port_ok         (o_port_ok),
      .o_port_next_ok    (o_port_next_ok),
      .o_evict_room      (evict_room),
      .i_evict_free      (evict_free),
      .i_valid           (valid_vec)
  );

  // Lookup issue
  lkp_info_t               chk_stage;
  lkp_info_t               lkp_stage;
  logic      [SF_WAYS-1:0] lkp_stage_locks;
  logic                    lkp_stage_excl_pass;
  logic                    excl_pass;

  zci_trk_lookup #(
      .TRACKERS(TRACKERS)
  ) u_lookup (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_req            (req_lkp),
      .o_grant          (grant_lkp),
      .i_state          (st),
      .i_alloc_valid    (i_alloc_valid),
      .i_alloc_idx      (o_alloc_idx),
      .i_alloc_req      (i_alloc_req),
      .i_alloc_line     (alloc_line),
      .o_direct         (lkp_direct),
      .i_lock           (lock_vec),
      .i_lines          (line_vec),
      .i_ways           (way_vec),
      .o_lkp_valid      (o_lkp_valid),
      .o_lkp            (o_lkp),
      .i_lkp_ready      (i_lkp_ready),
      .i_lkp_rsp_valid  (i_lkp_rsp_valid),
      .i_lkp_rsp_trk    (i_lkp_rsp.trk),
      .o_chk            (chk_stage),
      .i_excl_pass      (excl_pass),
      .o_stage          (lkp_stage),
      .o_stage_locks    (lkp_stage_locks),
      .o_stage_excl_pass(lkp_stage_excl_pass)
  );

  // Lookup decision and victim check
  logic      lkp_dropped;
  logic      rd_direct_ok;
  logic      snp_direct_ok;
  logic      cpl_direct_ok;
  flt_note_t flt_lkp;
  flt_note_t flt_snp;
  logic      mon_set;
  logic      mon_clr;

  assign lkp_dropped = st[lkp_stage.trk].wait_pred || st[lkp_stage.trk].bypass;

  zci_trk_decide #(
      .SLICE   (SLICE),
      .TRACKERS(TRACKERS)
  ) u_decide (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_lkp_rsp_valid   (i_lkp_rsp_valid),
      .i_lkp_rsp         (i_lkp_rsp),
      .i_lkp             (lkp_stage),
      .i_locks           (lkp_stage_locks),
      .i_dropped         (lkp_dropped),
      .i_excl_pass       (lkp_stage_excl_pass),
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

  // Copies of the decisions for each group of entries
  logic  lkp_cmd_snoop;
  port_t lkp_cmd_port;

  zci_trk_fanout #(
      .TRACKERS(TRACKERS)
  ) u_fanout (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cmd_valid     (cmd_valid),
      .i_cmd           (cmd),
      .i_lkp_port      (lkp_stage.port),
      .o_lkp_cmd       (lkp_cmd_copy),
      .o_victim_cmd    (victim_cmd_copy),
      .o_snoop_cmd     (snoop_cmd_copy),
      .o_sel           (cmd_sel),
      .o_lkp_snoop     (lkp_cmd_snoop),
      .o_lkp_snoop_port(lkp_cmd_port)
  );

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
      .i_lkp             (lkp_stage),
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

  // Exclusive monitors
  zci_trk_mon #(
      .TRACKERS(TRACKERS)
  ) u_mon (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_chk      (chk_stage),
      .o_chk_pass (excl_pass),
      .i_lkp      (lkp_stage),
      .i_set      (mon_set),
      .i_clr      (mon_clr),
      .i_req_clr  (req_clr),
      .i_lines    (line_vec),
      .o_grant_clr(grant_clr)
  );

  // Events, faults and read-data notices
  zci_trk_events #(
      .SLICE   (SLICE),
      .TRACKERS(TRACKERS)
  ) u_events (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_state           (st),
      .i_alloc           (alloc_sel | evict_sel),
      .i_lkp_rsp_valid   (i_lkp_rsp_valid),
      .i_lkp_rsp_trk     (i_lkp_rsp.trk),
      .i_mem_rbeat_valid (i_mem_rbeat_valid),
      .i_mem_rbeat       (i_mem_rbeat),
      .i_mem_b_valid     (i_mem_b_valid),
      .i_mem_b           (i_mem_b),
      .i_wdata_done_valid(i_wdata_done_valid),
      .i_wdata_done_trk  (i_wdata_done_trk),
      .i_rdone_valid     (i_rdone_valid),
      .i_rdone           (i_rdone),
      .i_bdone_valid     (i_bdone_valid),
      .i_bdone           (i_bdone),
      .i_rack_valid      (i_rack_valid),
      .i_rack            (i_rack),
      .i_wack_valid      (i_wack_valid),
      .i_wack            (i_wack),
      .o_lkp_rsp_sel     (lkp_rsp_sel),
      .o_rbeat_sel       (rbeat_sel),
      .o_mem_b_sel       (mem_b_sel),
      .o_wdata_sel       (wdata_sel),
      .o_rdone_sel       (rdone_sel),
      .o_bdone_sel       (bdone_sel),
      .o_rack_sel        (rack_sel),
      .o_wack_sel        (wack_sel),
      .i_snp_issue       (o_snp_valid && i_snp_ready),
      .i_snp_trk         (o_snp.trk),
      .i_snp_match       (snp_match),
      .i_snp_record_wb   (snp_record_wb),
      .i_snp_record_wc   (snp_record_wc),
      .i_holds           (holds_vec),
      .i_bypass_done     (bypass_done_vec),
      .i_write_open      (write_open_vec),
      .o_ahead_sel       (ahead_sel),
      .o_ahead_wb        (ahead_wb),
      .o_ahead_wc        (ahead_wc),
      .i_flt_lkp         (flt_lkp),
      .i_flt_snp         (flt_snp),
      .i_snp_rsp_valid   (i_snp_rsp_valid),
      .i_snp_rsp         (i_snp_rsp),
      .o_flt_busy        (flt_busy),
      .o_flt_valid       (o_flt_valid),
      .o_flt             (o_flt),
      .i_lbuf_wr_valid   (i_lbuf_wr_valid),
      .i_lbuf_wr         (i_lbuf_wr),
      .o_note_valid      (o_note_valid),
      .o_note            (o_note),
      .i_snp_open        (snp_open_vec),
      .i_lkp_snoop       (lkp_cmd_snoop),
      .i_lkp_snoop_port  (lkp_cmd_port),
      .o_port_wait       (o_port_wait)
  );

  // Assertions

`ifndef SYNTHESIS
  // Every tracker retires within this many cycles, which covers the default snoop and
  // RACK/WACK timeouts of 4,096 cycles several times over.
  localparam int AGE_LIMIT = 100000;

  logic [TRACKERS-1:0][$clog2(AGE_LIMIT+1)-1:0] age_r;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < TRACKERS; t++) begin
      if (!i_rst_n || !valid_vec[t]) age_r[t] <= '0;
      else if (age_r[t] != '1) age_r[t] <= age_r[t] + 1'b1;
    end
  end

  a_snoop_in_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_snp_valid |-> o_snp.addr[SLICE_BIT] == 1'(SLICE));
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> valid_vec != '1);
  for (genvar t = 0; t < TRACKERS; t++) begin : g_age
    a_retire_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(age_r[t]) < AGE_LIMIT);
  end
  a_one_cpl_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {|grant_cpl, |cpl_direct_sel, cmd_valid[CMD_SNOOP] && cmd[CMD_SNOOP].cpl_direct}
  ));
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

  // Line chains and way locks
  zci_trk_chain #(
      .TRACKERS(TRACKERS)
  ) u_chain (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (valid_vec),
      .i_holds      (holds_vec),
      .i_wait_pred  (wait_pred_vec),
      .i_lines      (line_vec),
      .i_alt        (alt_vec),
      .i_alt_lines  (alt_line_vec),
      .i_lock       (lock_vec),
      .i_ways       (way_vec),
      .i_fresh      (alloc_sel | evict_sel),
      .i_alloc_valid(i_alloc_valid),
      .i_alloc_line (alloc_line),
      .i_alloc_pred (alloc_pred),
      .i_victim_take(evict_go || (cmd_valid[CMD_VICTIM] && cmd[CMD_VICTIM].handover)),
      .i_victim_line(evict_info.line),
      .i_victim_way (cmd[CMD_VICTIM].way),
      .i_lkp_lock   (cmd_valid[CMD_LKP] && cmd[CMD_LKP].lock),
      .i_lkp_way    (cmd[CMD_LKP].way),
      .i_lkp_line   (lkp_stage.line)
  );
`endif

endmodule
