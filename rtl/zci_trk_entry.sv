// Tracker entry

module zci_trk_entry
  import zci_pkg::*;
  import zci_trk_pkg::*;
#(
    parameter int TRACKERS = NUM_TRK
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation
    input logic                      i_alloc_valid,
    input trk_alloc_t                i_alloc,
    input logic                      i_evict_valid,
    input logic                      i_evict_load,
    input trk_alloc_t                i_evict,
    input logic                      i_untail,
    input logic                      i_untail_alt,
    input logic       [TRACKERS-1:0] i_holds,

    // Decisions
    input logic                    i_lkp_rsp,
    input logic     [CMD_SRCS-1:0] i_cmd_valid,
    input trk_cmd_t                i_cmd      [CMD_SRCS],

    // Grants from the pickers
    input logic i_grant_lkp,
    input logic i_grant_snp,
    input logic i_grant_rd,
    input logic i_grant_wr,
    input logic i_grant_upd,
    input logic i_grant_cpl,
    input logic i_grant_retire,
    input logic i_grant_clr,
    input logic i_cpl_taken,
    input logic i_upd_done,
    input logic i_cpl_direct,

    // Memory and port events
    input logic i_rbeat,
    input logic i_rbeat_last,
    input logic i_mem_b,
    input logic i_mem_b_err,
    input logic i_wdata_done,
    input logic i_rdone,
    input logic i_bdone,
    input logic i_rack,
    input logic i_wack,

    // Writes of the snooped line released ahead of this tracker, at snoop issue
    input logic      i_ahead,
    input ace_mask_t i_ahead_wb,
    input ace_mask_t i_ahead_wc,

    // Write-pending bypass
    input logic      i_bypass_start,
    input trk_t      i_bypass_target,
    input logic      i_bydone,
    input ace_mask_t i_bydone_port,
    input logic      i_bydone_err,
    input logic      i_bydone_keep,
    input logic      i_bydone_take,

    // Write-pending writes of this line cancelled in their ports
    input ace_mask_t i_wcancel,

    output trk_state_t o_state
);

  // Request fields
  logic                     valid_r;
  txn_e                     txn_r;
  line_addr_t               line_r;
  port_t                    port_r;
  slot_t                    slot_r;
  id_t                      id_r;
  logic       [ PROT_W-1:0] prot_r;
  logic                     excl_r;
  logic                     exokay_r;
  logic                     full_line_r;

  // Chain
  logic                     tail_r;
  logic                     holds_r;
  logic                     wait_pred_r;
  trk_t                     pred_r;
  logic                     bypass_r;
  trk_t                     bypass_target_r;
  ace_mask_t                ahead_wb_r;
  ace_mask_t                ahead_wc_r;

  // Flow
  logic                     done_r;
  logic                     lkp_pending_r;
  logic                     lkp_busy_r;
  logic                     lock_r;
  sf_way_t                  lock_way_r;
  logic       [SF_WAYS-1:0] avoid_r;
  snp_e                     snoop_type_r;
  ace_mask_t                targets_r;
  ace_mask_t                hit_presence_r;
  logic                     hit_owner_unique_r;
  logic                     hit_poison_r;
  logic                     rebuild_r;
  logic                     alt_valid_r;
  logic                     alt_tail_r;
  line_addr_t               alt_line_r;


  // Next-state copies
  logic                     valid_nxt;
  txn_e                     txn_nxt;
  line_addr_t               line_nxt;
  port_t                    port_nxt;
  slot_t                    slot_nxt;
  id_t                      id_nxt;
  logic       [ PROT_W-1:0] prot_nxt;
  logic                     excl_nxt;
  logic                     exokay_nxt;
  logic                     full_line_nxt;
  logic                     tail_nxt;
  logic                     holds_nxt;
  logic                     wait_pred_nxt;
  trk_t                     pred_nxt;
  logic                     bypass_nxt;
  trk_t                     bypass_target_nxt;
  ace_mask_t                ahead_wb_nxt;
  ace_mask_t                ahead_wc_nxt;
  logic                     done_nxt;
  logic                     lkp_pending_nxt;
  logic                     lkp_busy_nxt;
  logic                     lock_nxt;
  sf_way_t                  lock_way_nxt;
  logic       [SF_WAYS-1:0] avoid_nxt;
  snp_e                     snoop_type_nxt;
  ace_mask_t                targets_nxt;
  ace_mask_t                hit_presence_nxt;
  logic                     hit_owner_unique_nxt;
  logic                     hit_poison_nxt;
  logic                     rebuild_nxt;
  logic                     alt_valid_nxt;
  logic                     alt_tail_nxt;
  line_addr_t               alt_line_nxt;

  // The bypass flag of an allocation is read from the request before the select
  /* verilator lint_off UNUSEDSIGNAL */
  trk_alloc_t               alloc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     alloc_any;
  logic                     cmd_valid;
  // The tracker index and direct-issue flags of a decision are for the shared logic
  /* verilator lint_off UNUSEDSIGNAL */
  trk_cmd_t                 cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  trk_queue_t               queue;
  logic                     upd_idle;
  logic                     snp_open;
  logic                     lkp_dropped;
  logic                     release_ok;
  logic                     relookup;
  logic                     alloc_bypass;
  logic                     alloc_clears;
  logic                     evict_snoops;
  logic                     alloc_done;

  // Select the decision addressed to this tracker
  always_comb begin
    cmd_valid = |i_cmd_valid;
    cmd       = i_cmd[CMD_SNOOP];
    if (i_cmd_valid[CMD_LKP]) cmd = i_cmd[CMD_LKP];
    else if (i_cmd_valid[CMD_VICTIM]) cmd = i_cmd[CMD_VICTIM];
  end

  assign alloc_any = i_alloc_valid || i_evict_valid;
  assign alloc = i_alloc_valid ? i_alloc : i_evict;
  assign lkp_dropped = i_lkp_rsp && (wait_pred_r || bypass_r);

  // Decide the flow flags of each allocation kind before the late allocation select.
  // An eviction never bypasses.
  assign alloc_bypass = i_alloc_valid && i_alloc.bypass;
  assign evict_snoops = i_evict_valid && i_evict.targets != '0;
  assign alloc_done = alloc_bypass || (i_evict_valid && i_evict.targets == '0);

  // An eviction whose write failed, in memory or in the write it waited on, looks its line up again
  assign relookup = txn_r == TXN_BACK_INVAL &&
      ((i_mem_b && i_mem_b_err) || (queue.wait_event && queue.wait_fail));

  // A WriteBack or WriteClean that bypasses is performed at once, so it clears the monitors
  assign alloc_clears = alloc_bypass && i_alloc.txn inside {TXN_WRITE_BACK, TXN_WRITE_CLEAN};

  // Release the line once every step that orders later trackers is over. A bypassing
  // write also waits for its predecessor, so trackers chained behind it never start while
  // the tracker it bypassed still holds the line.
  assign release_ok = holds_r && !wait_pred_r && done_r && !lkp_pending_r && !lkp_busy_r
      && !queue.need_snp && !queue.snp_busy && !queue.need_rd && !queue.rd_busy && !queue.io_busy
      && queue.wpend_wait == '0 && !queue.ack_wait && !queue.clr_pending;

  // Snoop, memory, filter and completion steps, and the port handshakes after them
  zci_trk_entry_queue u_queue (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc_valid     (i_alloc_valid),
      .i_alloc_any       (alloc_any),
      .i_load            (i_alloc_valid || i_evict_load),
      .i_alloc           (alloc),
      .i_alloc_bypass    (alloc_bypass),
      .i_alloc_write     (alloc_bypass && i_alloc.txn != TXN_WRITE_EVICT),
      .i_alloc_clears    (alloc_clears),
      .i_alloc_bydone    (alloc_bypass && i_alloc.txn == TXN_WRITE_EVICT),
      .i_evict_snoops    (evict_snoops),
      .i_cmd_valid       (cmd_valid),
      .i_cmd             (cmd),
      .i_victim_exokay   (i_cmd_valid[CMD_VICTIM] && i_cmd[CMD_VICTIM].exokay),
      .i_bypass_start    (i_bypass_start),
      .i_grant_snp       (i_grant_snp),
      .i_grant_rd        (i_grant_rd),
      .i_grant_wr        (i_grant_wr),
      .i_grant_upd       (i_grant_upd),
      .i_grant_cpl       (i_grant_cpl),
      .i_upd_done        (i_upd_done),
      .i_cpl_taken       (i_cpl_taken),
      .i_cpl_direct      (i_cpl_direct),
      .i_rbeat           (i_rbeat),
      .i_rbeat_last      (i_rbeat_last),
      .i_mem_b           (i_mem_b),
      .i_mem_b_err       (i_mem_b_err),
      .i_wdata_done      (i_wdata_done),
      .i_rdone           (i_rdone),
      .i_bdone           (i_bdone),
      .i_rack            (i_rack),
      .i_wack            (i_wack),
      .i_bypass          (bypass_r),
      .i_bydone          (i_bydone),
      .i_bydone_port     (i_bydone_port),
      .i_bydone_err      (i_bydone_err),
      .i_bydone_keep     (i_bydone_keep),
      .i_bydone_take     (i_bydone_take),
      .i_grant_clr       (i_grant_clr),
      .i_wcancel         (i_wcancel),
      .i_txn             (txn_r),
      .i_port            (port_r),
      .i_excl            (excl_r),
      .i_lock            (lock_r),
      .i_hit_presence    (hit_presence_r),
      .i_hit_owner_unique(hit_owner_unique_r),
      .i_rebuild         (rebuild_r),
      .o_queue           (queue),
      .o_upd_idle        (upd_idle),
      .o_snp_open        (snp_open)
  );

  always_comb begin
    valid_nxt            = valid_r;
    txn_nxt              = txn_r;
    line_nxt             = line_r;
    port_nxt             = port_r;
    slot_nxt             = slot_r;
    id_nxt               = id_r;
    prot_nxt             = prot_r;
    excl_nxt             = excl_r;
    exokay_nxt           = exokay_r;
    full_line_nxt        = full_line_r;
    tail_nxt             = tail_r;
    holds_nxt            = holds_r;
    wait_pred_nxt        = wait_pred_r;
    pred_nxt             = pred_r;
    bypass_nxt           = bypass_r;
    bypass_target_nxt    = bypass_target_r;
    ahead_wb_nxt         = ahead_wb_r;
    ahead_wc_nxt         = ahead_wc_r;
    done_nxt             = done_r;
    lkp_pending_nxt      = lkp_pending_r;
    lkp_busy_nxt         = lkp_busy_r;
    lock_nxt             = lock_r;
    lock_way_nxt         = lock_way_r;
    avoid_nxt            = avoid_r;
    snoop_type_nxt       = snoop_type_r;
    targets_nxt          = targets_r;
    hit_presence_nxt     = hit_presence_r;
    hit_owner_unique_nxt = hit_owner_unique_r;
    hit_poison_nxt       = hit_poison_r;
    rebuild_nxt          = rebuild_r;
    alt_valid_nxt        = alt_valid_r;
    alt_tail_nxt         = alt_tail_r;
    alt_line_nxt         = alt_line_r;

    // Chain and line ownership
    if (i_untail) tail_nxt = 1'b0;
    if (i_untail_alt) alt_tail_nxt = 1'b0;
    if (wait_pred_r && !i_holds[pred_r]) wait_pred_nxt = 1'b0;
    if (release_ok) holds_nxt = 1'b0;

    // Lookup bookkeeping
    if (i_grant_lkp) lkp_busy_nxt = 1'b1;
    if (lkp_dropped) lkp_busy_nxt = 1'b0;

    // Apply a decision
    if (cmd_valid) begin
      if (cmd.replay) begin
        lkp_busy_nxt = 1'b0;
        exokay_nxt   = 1'b0;
        if (cmd.avoid) avoid_nxt[cmd.way] = 1'b1;
        if (cmd.avoid_clear) avoid_nxt = '0;
      end else if (cmd.lkp_done) begin
        lkp_busy_nxt    = 1'b0;
        lkp_pending_nxt = 1'b0;
      end
      if (cmd.lock) begin
        lock_nxt     = 1'b1;
        lock_way_nxt = cmd.way;
      end
      if (cmd.unlock) lock_nxt = 1'b0;
      if (cmd.snoop) begin
        snoop_type_nxt       = cmd.snoop_type;
        targets_nxt          = cmd.targets;
        hit_presence_nxt     = cmd.hit_presence;
        hit_owner_unique_nxt = cmd.hit_owner_unique;
        hit_poison_nxt       = cmd.hit_poison;
        rebuild_nxt          = cmd.rebuild;
      end

      // Move to the victim line and keep the failed line chained until release
      if (cmd.handover) begin
        line_nxt      = cmd.line;
        alt_valid_nxt = 1'b1;
        alt_tail_nxt  = tail_r && !i_untail;
        alt_line_nxt  = line_r;
        tail_nxt      = 1'b1;
        ahead_wb_nxt  = '0;
        ahead_wc_nxt  = '0;
      end

      // Look the line up again after a failed eviction
      if (cmd.reinstall) begin
        lkp_pending_nxt = 1'b1;
        avoid_nxt       = '0;
      end
      if (cmd.done && !cmd.reinstall) done_nxt = 1'b1;
      if (cmd.exokay) exokay_nxt = 1'b1;
    end

    // Start a bypassing write ahead of the tracker that waits for it
    if (i_bypass_start) begin
      bypass_nxt        = 1'b1;
      bypass_target_nxt = i_bypass_target;
      lkp_pending_nxt   = 1'b0;
      done_nxt          = 1'b1;
    end

    // Unlock after the memory write, or after the writes waited on, when no filter write follows
    if (i_mem_b && !i_mem_b_err && lock_r && !queue.upd.need && !queue.upd_busy) lock_nxt = 1'b0;
    if (queue.wait_event && !queue.wait_fail && queue.wait_done && lock_r && !queue.upd.need &&
        !queue.need_wr && !queue.wr_busy) begin
      lock_nxt = 1'b0;
    end

    // Look the line up again after a failed eviction write
    if (relookup) begin
      lkp_pending_nxt = 1'b1;
      avoid_nxt       = '0;
    end

    // Drop the lock when the last filter write lands, but not during a rebuild broadcast.
    // This comes after the memory responses, because an error there in the same cycle can
    // queue a poison update that still needs the way.
    if (i_upd_done && upd_idle && !(rebuild_r && snp_open)) lock_nxt = 1'b0;
    if (i_ahead) begin
      ahead_wb_nxt = i_ahead_wb;
      ahead_wc_nxt = i_ahead_wc;
    end

    // Load the payload of a new tracker. The eviction candidate takes the victim's payload
    // in every cycle, so that the late eviction decision drives only the flags. This is safe
    // because the payload of a free tracker is never read.
    if (i_alloc_valid || i_evict_load) begin
      txn_nxt = alloc.txn;
      line_nxt = alloc.line;
      port_nxt = alloc.port;
      slot_nxt = alloc.slot;
      id_nxt = alloc.id;
      prot_nxt = alloc.prot;
      excl_nxt = alloc.excl;
      full_line_nxt = alloc.full_line;
      pred_nxt = alloc.pred;
      bypass_target_nxt = alloc.bypass_target;
      ahead_wb_nxt = '0;
      ahead_wc_nxt = '0;
      snoop_type_nxt = SNP_CLEAN_INVALID;
      targets_nxt = alloc.targets;
      hit_presence_nxt = alloc.targets;
      hit_owner_unique_nxt = alloc.owner_unique;
      hit_poison_nxt = 1'b0;
    end

    // Allocate
    if (alloc_any) begin
      valid_nxt = 1'b1;
      exokay_nxt = 1'b0;
      tail_nxt = 1'b1;
      holds_nxt = 1'b1;
      wait_pred_nxt = alloc.pred_valid;
      bypass_nxt = alloc_bypass;
      lkp_pending_nxt = i_alloc_valid && !i_alloc.bypass;
      lkp_busy_nxt = alloc.lkp_direct;
      lock_nxt = 1'b0;
      avoid_nxt = '0;
      rebuild_nxt = 1'b0;
      alt_valid_nxt = 1'b0;
      alt_tail_nxt = 1'b0;
      done_nxt = alloc_done;
    end

    // Retire
    if (i_grant_retire) begin
      valid_nxt = 1'b0;
      tail_nxt  = 1'b0;
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r       <= 1'b0;
      tail_r        <= 1'b0;
      holds_r       <= 1'b0;
      wait_pred_r   <= 1'b0;
      bypass_r      <= 1'b0;
      done_r        <= 1'b0;
      lkp_pending_r <= 1'b0;
      lkp_busy_r    <= 1'b0;
      lock_r        <= 1'b0;
      avoid_r       <= '0;
      rebuild_r     <= 1'b0;
      alt_valid_r   <= 1'b0;
      alt_tail_r    <= 1'b0;
      exokay_r      <= 1'b0;
    end else begin
      valid_r       <= valid_nxt;
      tail_r        <= tail_nxt;
      holds_r       <= holds_nxt;
      wait_pred_r   <= wait_pred_nxt;
      bypass_r      <= bypass_nxt;
      done_r        <= done_nxt;
      lkp_pending_r <= lkp_pending_nxt;
      lkp_busy_r    <= lkp_busy_nxt;
      lock_r        <= lock_nxt;
      avoid_r       <= avoid_nxt;
      rebuild_r     <= rebuild_nxt;
      alt_valid_r   <= alt_valid_nxt;
      alt_tail_r    <= alt_tail_nxt;
      exokay_r      <= exokay_nxt;
    end
  end

  // Payload fields, meaningful only under the flags above
  always_ff @(posedge i_clk) begin
    txn_r              <= txn_nxt;
    line_r             <= line_nxt;
    port_r             <= port_nxt;
    slot_r             <= slot_nxt;
    id_r               <= id_nxt;
    prot_r             <= prot_nxt;
    excl_r             <= excl_nxt;
    full_line_r        <= full_line_nxt;
    pred_r             <= pred_nxt;
    bypass_target_r    <= bypass_target_nxt;
    ahead_wb_r         <= ahead_wb_nxt;
    ahead_wc_r         <= ahead_wc_nxt;
    lock_way_r         <= lock_way_nxt;
    snoop_type_r       <= snoop_type_nxt;
    targets_r          <= targets_nxt;
    hit_presence_r     <= hit_presence_nxt;
    hit_owner_unique_r <= hit_owner_unique_nxt;
    hit_poison_r       <= hit_poison_nxt;
    alt_line_r         <= alt_line_nxt;
  end

  // State seen by the shared logic
  always_comb begin
    o_state.valid            = valid_r;
    o_state.txn              = txn_r;
    o_state.line             = line_r;
    o_state.port             = port_r;
    o_state.slot             = slot_r;
    o_state.id               = id_r;
    o_state.prot             = prot_r;
    o_state.excl             = excl_r;
    o_state.exokay           = exokay_r;
    o_state.full_line        = full_line_r;
    o_state.is_mu            = valid_r && txn_is_mem_update(txn_r) && port_r < PORT_W'(NUM_ACE);
    o_state.is_evict         = valid_r && txn_r == TXN_BACK_INVAL;
    o_state.write_open       = o_state.is_mu && !queue.b_acked;
    o_state.tail             = tail_r;
    o_state.holds            = holds_r;
    o_state.wait_pred        = wait_pred_r;
    o_state.bypass           = bypass_r;
    o_state.bypass_done      = bypass_r && !queue.need_wr && !queue.wr_busy && !queue.bydone;
    o_state.lock             = lock_r;
    o_state.lock_way         = lock_way_r;
    o_state.avoid            = avoid_r;
    o_state.wpend_wait       = queue.wpend_wait;
    o_state.ahead_wb         = ahead_wb_r;
    o_state.ahead_wc         = ahead_wc_r;
    o_state.snoop_type       = snoop_type_r;
    o_state.targets          = targets_r;
    o_state.hit_presence     = hit_presence_r;
    o_state.hit_owner_unique = hit_owner_unique_r;
    o_state.hit_poison       = hit_poison_r;
    o_state.rebuild          = rebuild_r;
    o_state.alt_valid        = valid_r && alt_valid_r;
    o_state.alt_tail         = alt_tail_r;
    o_state.alt_line         = alt_line_r;
    o_state.upd_line         = queue.upd_alt ? alt_line_r : line_r;
    o_state.cancel_hit       = queue.cancel_hit;
    o_state.upd_presence     = queue.upd.presence;
    o_state.upd_owner_unique = queue.upd.owner_unique;
    o_state.upd_poison       = queue.upd.poison;
    o_state.upd_touch        = queue.upd.touch;
    o_state.cpl_on_data      = queue.cpl_on_data;
    o_state.cpl_at_last      = queue.cpl_at_last;
    o_state.cpl_resp         = queue.cpl_resp;
    o_state.cpl_has_data     = queue.cpl_has_data;

    o_state.req_lkp          = lkp_pending_r && !lkp_busy_r && !wait_pred_r;
    o_state.req_snp          = queue.need_snp;
    o_state.req_rd           = queue.req_rd;
    o_state.req_wr           = queue.req_wr;
    o_state.req_upd          = queue.req_upd;
    o_state.req_cpl          = queue.req_cpl;
    o_state.req_retire       = valid_r && !holds_r && !lock_r && !queue.bydone && queue.port_idle;

    o_state.req_clr          = queue.clr_pending;
    o_state.snp_open         = queue.need_snp || queue.snp_busy;

    // Keep the waiting tracker from seeing the write end until its monitor clear is taken
    o_state.bydone           = queue.bydone && !queue.clr_pending;
    o_state.bydone_target    = bypass_target_r;
    o_state.bydone_err       = queue.bydone_err;
    o_state.bydone_keep      = txn_r == TXN_WRITE_CLEAN;
  end

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_any |-> !valid_r);
  a_evict_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evict_valid |-> i_evict_load);
  a_one_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_alloc_valid && i_evict_valid));
  a_evict_no_bypass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evict_valid |-> !i_evict.bypass);
  a_one_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_cmd_valid));
  a_cmd_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_valid |-> valid_r);
  a_retire_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_grant_retire |-> !holds_r && !lock_r && !queue.upd.need && !queue.upd_busy
                   && !queue.rd_busy && !queue.wr_busy && !queue.snp_busy);
  a_update_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_upd |-> lock_r);
  a_handover_evict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cmd_valid && (cmd.handover || cmd.reinstall) |-> txn_r == TXN_BACK_INVAL);
  a_handover_other_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r && alt_valid_r |-> alt_line_r != line_r);
  a_exokay_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r && exokay_r |-> excl_r);
`endif

endmodule
