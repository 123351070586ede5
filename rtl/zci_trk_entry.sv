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
  logic                         valid_r;
  txn_e                         txn_r;
  line_addr_t                   line_r;
  port_t                        port_r;
  slot_t                        slot_r;
  id_t                          id_r;
  logic       [     PROT_W-1:0] prot_r;
  logic                         excl_r;
  logic                         exokay_r;
  logic                         full_line_r;

  // Chain
  logic                         tail_r;
  logic                         holds_r;
  logic                         wait_pred_r;
  trk_t                         pred_r;
  logic                         bypass_r;
  trk_t                         bypass_target_r;
  ace_mask_t                    ahead_wb_r;
  ace_mask_t                    ahead_wc_r;

  // Flow
  logic                         done_r;
  logic                         lkp_pending_r;
  logic                         lkp_busy_r;
  logic                         lock_r;
  sf_way_t                      lock_way_r;
  logic       [    SF_WAYS-1:0] avoid_r;
  logic                         need_snp_r;
  logic                         snp_busy_r;
  snp_e                         snoop_type_r;
  ace_mask_t                    targets_r;
  ace_mask_t                    hit_presence_r;
  logic                         hit_owner_unique_r;
  logic                         hit_poison_r;
  logic                         rebuild_r;
  logic                         alt_valid_r;
  logic                         alt_tail_r;
  line_addr_t                   alt_line_r;
  logic                         upd_alt_r;
  ace_mask_t                    cancel_seen_r;
  ace_mask_t                    wpend_wait_r;
  logic                         bypass_err_r;
  logic                         need_rd_r;
  logic                         rd_busy_r;
  logic                         need_wr_r;
  logic                         wr_busy_r;
  logic                         wdata_ok_r;
  logic                         need_upd_r;
  logic                         upd_busy_r;
  logic                         upd_after_wr_r;
  ace_mask_t                    upd_presence_r;
  logic                         upd_owner_unique_r;
  logic                         upd_poison_r;
  logic                         upd_touch_r;
  logic                         cpl_pending_r;
  logic                         cpl_hold_io_r;
  logic                         cpl_on_data_r;
  logic                         cpl_at_last_r;
  logic                         cpl_shared_dyn_r;
  logic       [RRESP_ACE_W-1:0] cpl_resp_r;
  logic                         cpl_has_data_r;

  // Port handshakes still owed
  logic                         rel_on_rack_r;
  logic                         wait_rdone_r;
  logic                         wait_bdone_r;
  logic                         b_acked_r;
  logic                         wait_rack_r;
  logic                         wait_wack_r;
  logic                         bydone_r;
  logic                         bydone_err_r;
  logic                         clr_pending_r;

  // Next-state copies
  logic                         valid_nxt;
  txn_e                         txn_nxt;
  line_addr_t                   line_nxt;
  port_t                        port_nxt;
  slot_t                        slot_nxt;
  id_t                          id_nxt;
  logic       [     PROT_W-1:0] prot_nxt;
  logic                         excl_nxt;
  logic                         exokay_nxt;
  logic                         full_line_nxt;
  logic                         tail_nxt;
  logic                         holds_nxt;
  logic                         wait_pred_nxt;
  trk_t                         pred_nxt;
  logic                         bypass_nxt;
  trk_t                         bypass_target_nxt;
  ace_mask_t                    ahead_wb_nxt;
  ace_mask_t                    ahead_wc_nxt;
  logic                         done_nxt;
  logic                         lkp_pending_nxt;
  logic                         lkp_busy_nxt;
  logic                         lock_nxt;
  sf_way_t                      lock_way_nxt;
  logic       [    SF_WAYS-1:0] avoid_nxt;
  logic                         need_snp_nxt;
  logic                         snp_busy_nxt;
  snp_e                         snoop_type_nxt;
  ace_mask_t                    targets_nxt;
  ace_mask_t                    hit_presence_nxt;
  logic                         hit_owner_unique_nxt;
  logic                         hit_poison_nxt;
  logic                         rebuild_nxt;
  logic                         alt_valid_nxt;
  logic                         alt_tail_nxt;
  line_addr_t                   alt_line_nxt;
  logic                         upd_alt_nxt;
  ace_mask_t                    cancel_seen_nxt;
  ace_mask_t                    wpend_wait_nxt;
  logic                         bypass_err_nxt;
  logic                         need_rd_nxt;
  logic                         rd_busy_nxt;
  logic                         need_wr_nxt;
  logic                         wr_busy_nxt;
  logic                         wdata_ok_nxt;
  logic                         need_upd_nxt;
  logic                         upd_busy_nxt;
  logic                         upd_after_wr_nxt;
  ace_mask_t                    upd_presence_nxt;
  logic                         upd_owner_unique_nxt;
  logic                         upd_poison_nxt;
  logic                         upd_touch_nxt;
  logic                         cpl_pending_nxt;
  logic                         cpl_hold_io_nxt;
  logic                         cpl_on_data_nxt;
  logic                         cpl_at_last_nxt;
  logic                         cpl_shared_dyn_nxt;
  logic       [RRESP_ACE_W-1:0] cpl_resp_nxt;
  logic                         cpl_has_data_nxt;
  logic                         rel_on_rack_nxt;
  logic                         wait_rdone_nxt;
  logic                         wait_bdone_nxt;
  logic                         b_acked_nxt;
  logic                         wait_rack_nxt;
  logic                         wait_wack_nxt;
  logic                         bydone_nxt;
  logic                         bydone_err_nxt;
  logic                         clr_pending_nxt;

  // The bypass flag of an allocation is read from the request before the select
  /* verilator lint_off UNUSEDSIGNAL */
  trk_alloc_t                   alloc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         alloc_any;
  logic                         cmd_valid;
  // The tracker index and direct-issue flags of a decision are for the shared logic
  /* verilator lint_off UNUSEDSIGNAL */
  trk_cmd_t                     cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         lkp_dropped;
  logic                         io_busy;
  logic                         release_ok;
  logic                         is_write_data;
  logic                         is_invalidating;
  logic                         beat_fires_cpl;
  ace_mask_t                    requester;
  ace_mask_t                    wait_left;
  ace_mask_t                    cancel_hit;
  logic                         wait_failed;
  logic                         retires_at_b;
  logic                         alloc_bypass;
  logic                         alloc_clears;
  logic                         evict_snoops;
  logic                         alloc_done;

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
  assign requester = port_mask(port_r);
  assign is_write_data = txn_has_wdata(txn_r);
  assign is_invalidating = txn_invalidates(txn_r);
  assign io_busy = need_wr_r || wr_busy_r || need_upd_r || upd_busy_r;
  assign beat_fires_cpl = i_rbeat && cpl_on_data_r && (!cpl_at_last_r || i_rbeat_last);
  assign cancel_hit = wpend_wait_r & cancel_seen_r;
  assign wait_left = wpend_wait_r & ~(i_bydone ? i_bydone_port : '0) & ~cancel_hit;
  assign wait_failed = (i_bydone && i_bydone_err) || cancel_hit != '0;
  assign retires_at_b = txn_retires_at_b(txn_r) && port_r < PORT_W'(NUM_ACE);

  // Decide the flow flags of each allocation kind before the late allocation select.
  // An eviction never bypasses.
  assign alloc_bypass = i_alloc_valid && i_alloc.bypass;
  assign evict_snoops = i_evict_valid && i_evict.targets != '0;
  assign alloc_done = alloc_bypass || (i_evict_valid && i_evict.targets == '0);

  // A WriteBack or WriteClean that bypasses is performed at once, so it clears the monitors
  assign alloc_clears = alloc_bypass && i_alloc.txn inside {TXN_WRITE_BACK, TXN_WRITE_CLEAN};

  // Release the line once every step that orders later trackers is over. A bypassing
  // write also waits for its predecessor, so trackers chained behind it never start while
  // the tracker it bypassed still holds the line.
  assign release_ok = holds_r && !wait_pred_r && done_r && !lkp_pending_r && !lkp_busy_r
      && !need_snp_r && !snp_busy_r && !need_rd_r && !rd_busy_r && !io_busy
      && wpend_wait_r == '0 && !(rel_on_rack_r && (wait_rack_r || wait_wack_r)) && !clr_pending_r;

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
    need_snp_nxt         = need_snp_r;
    snp_busy_nxt         = snp_busy_r;
    snoop_type_nxt       = snoop_type_r;
    targets_nxt          = targets_r;
    hit_presence_nxt     = hit_presence_r;
    hit_owner_unique_nxt = hit_owner_unique_r;
    hit_poison_nxt       = hit_poison_r;
    rebuild_nxt          = rebuild_r;
    alt_valid_nxt        = alt_valid_r;
    alt_tail_nxt         = alt_tail_r;
    alt_line_nxt         = alt_line_r;
    upd_alt_nxt          = upd_alt_r;
    cancel_seen_nxt      = cancel_seen_r | i_wcancel;
    wpend_wait_nxt       = wpend_wait_r;
    bypass_err_nxt       = bypass_err_r;
    need_rd_nxt          = need_rd_r;
    rd_busy_nxt          = rd_busy_r;
    need_wr_nxt          = need_wr_r;
    wr_busy_nxt          = wr_busy_r;
    wdata_ok_nxt         = wdata_ok_r;
    need_upd_nxt         = need_upd_r;
    upd_busy_nxt         = upd_busy_r;
    upd_after_wr_nxt     = upd_after_wr_r;
    upd_presence_nxt     = upd_presence_r;
    upd_owner_unique_nxt = upd_owner_unique_r;
    upd_poison_nxt       = upd_poison_r;
    upd_touch_nxt        = upd_touch_r;
    cpl_pending_nxt      = cpl_pending_r;
    cpl_hold_io_nxt      = cpl_hold_io_r;
    cpl_on_data_nxt      = cpl_on_data_r;
    cpl_at_last_nxt      = cpl_at_last_r;
    cpl_shared_dyn_nxt   = cpl_shared_dyn_r;
    cpl_resp_nxt         = cpl_resp_r;
    cpl_has_data_nxt     = cpl_has_data_r;
    rel_on_rack_nxt      = rel_on_rack_r;
    wait_rdone_nxt       = wait_rdone_r;
    wait_bdone_nxt       = wait_bdone_r;
    b_acked_nxt          = b_acked_r;
    wait_rack_nxt        = wait_rack_r;
    wait_wack_nxt        = wait_wack_r;
    bydone_nxt           = bydone_r && !i_bydone_take;
    bydone_err_nxt       = bydone_err_r;
    clr_pending_nxt      = clr_pending_r && !i_grant_clr;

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
      if (cmd.snp_done) snp_busy_nxt = 1'b0;
      if (cmd.lock) begin
        lock_nxt     = 1'b1;
        lock_way_nxt = cmd.way;
      end
      if (cmd.unlock) lock_nxt = 1'b0;
      if (cmd.snoop) begin
        need_snp_nxt         = !cmd.snoop_direct;
        snp_busy_nxt         = cmd.snoop_direct;
        snoop_type_nxt       = cmd.snoop_type;
        targets_nxt          = cmd.targets;
        hit_presence_nxt     = cmd.hit_presence;
        hit_owner_unique_nxt = cmd.hit_owner_unique;
        hit_poison_nxt       = cmd.hit_poison;
        rebuild_nxt          = cmd.rebuild;
      end

      // Move to the victim line and keep the failed line chained until release
      if (cmd.handover) begin
        line_nxt        = cmd.line;
        alt_valid_nxt   = 1'b1;
        alt_tail_nxt    = tail_r && !i_untail;
        alt_line_nxt    = line_r;
        tail_nxt        = 1'b1;
        upd_alt_nxt     = 1'b1;
        wpend_wait_nxt  = '0;
        ahead_wb_nxt    = '0;
        ahead_wc_nxt    = '0;
        cancel_seen_nxt = '0;
        bypass_err_nxt  = 1'b0;
      end

      // Look the line up again after a failed eviction
      if (cmd.reinstall) begin
        lkp_pending_nxt = 1'b1;
        avoid_nxt       = '0;
      end
      if (cmd.mem_rd) begin
        need_rd_nxt = !cmd.mem_rd_direct;
        rd_busy_nxt = cmd.mem_rd_direct;
      end
      if (cmd.mem_wr) need_wr_nxt = 1'b1;
      if (cmd.upd) begin
        need_upd_nxt         = 1'b1;
        upd_after_wr_nxt     = cmd.upd_after_wr;
        upd_presence_nxt     = cmd.presence;
        upd_owner_unique_nxt = cmd.owner_unique;
        upd_poison_nxt       = cmd.poison;
        upd_touch_nxt        = cmd.touch;
      end
      if (cmd.cpl || cmd.cpl_on_data) begin
        cpl_resp_nxt       = cmd.resp;
        cpl_has_data_nxt   = cmd.has_data;
        cpl_hold_io_nxt    = cmd.cpl_hold_io;
        cpl_shared_dyn_nxt = cmd.cpl_shared_dyn;
      end
      if (cmd.cpl) begin
        cpl_pending_nxt = !cmd.cpl_direct;
        if (cmd.cpl_direct) wait_rdone_nxt = 1'b1;
      end
      if (cmd.cpl_on_data) begin
        cpl_on_data_nxt = 1'b1;
        cpl_at_last_nxt = cmd.cpl_at_last;
      end
      if (cmd.wpend_wait != '0) wpend_wait_nxt = cmd.wpend_wait;
      if (cmd.done && !cmd.reinstall) done_nxt = 1'b1;
      if (cmd.exokay) exokay_nxt = 1'b1;

      // Clear the monitors through the clear port for an exclusive write that passes at its
      // victim check, because the lookup decision that held it left them alone
      if (i_cmd_valid[CMD_VICTIM] && i_cmd[CMD_VICTIM].exokay && txn_is_write(txn_r)) begin
        clr_pending_nxt = 1'b1;
      end
    end

    // Start a bypassing write ahead of the tracker that waits for it
    if (i_bypass_start) begin
      bypass_nxt        = 1'b1;
      bypass_target_nxt = i_bypass_target;
      lkp_pending_nxt   = 1'b0;
      need_wr_nxt       = txn_r != TXN_WRITE_EVICT;
      cpl_pending_nxt   = 1'b1;
      cpl_hold_io_nxt   = 1'b1;
      cpl_resp_nxt      = {2'b00, RESP_OKAY};
      cpl_has_data_nxt  = 1'b0;
      done_nxt          = 1'b1;
      clr_pending_nxt   = txn_r inside {TXN_WRITE_BACK, TXN_WRITE_CLEAN};
      if (txn_r == TXN_WRITE_EVICT) begin
        bydone_nxt     = 1'b1;
        bydone_err_nxt = 1'b0;
      end
    end

    // Filter write done
    if (i_upd_done) begin
      upd_busy_nxt = 1'b0;
      upd_alt_nxt  = 1'b0;
    end

    // Issue grants
    if (i_grant_snp) begin
      need_snp_nxt = 1'b0;
      snp_busy_nxt = 1'b1;
    end
    if (i_grant_rd) begin
      need_rd_nxt = 1'b0;
      rd_busy_nxt = 1'b1;
    end
    if (i_grant_wr) begin
      need_wr_nxt = 1'b0;
      wr_busy_nxt = 1'b1;
    end
    if (i_grant_upd) begin
      need_upd_nxt = 1'b0;
      upd_busy_nxt = 1'b1;
    end
    if (i_grant_cpl) begin
      cpl_pending_nxt = 1'b0;
      if (!txn_is_write(txn_r)) wait_rdone_nxt = 1'b1;
      else wait_bdone_nxt = 1'b1;
    end

    // Memory read beats
    if (i_rbeat) begin
      if (i_rbeat_last) rd_busy_nxt = 1'b0;
    end

    // A memory error fails only its own beat, which the line buffer flags, so the
    // completion keeps the line's response and data whatever beat it is sent from
    if (beat_fires_cpl) begin
      cpl_on_data_nxt = 1'b0;
      if (i_cpl_direct) wait_rdone_nxt = 1'b1;
      else cpl_pending_nxt = 1'b1;
    end

    // Memory write response
    if (i_mem_b) begin
      wr_busy_nxt = 1'b0;
      if (bypass_r) begin
        bydone_nxt     = 1'b1;
        bydone_err_nxt = i_mem_b_err;
      end
      if (!i_mem_b_err && lock_r && !need_upd_r && !upd_busy_r) lock_nxt = 1'b0;
      if (i_mem_b_err) begin
        if (is_write_data) cpl_resp_nxt[1:0] = RESP_SLVERR;

        // A hand-over's way holds the line it handed over, so a failed eviction write is
        // left to the lookup below and never poisons that way
        if (lock_r && !(txn_r inside {TXN_WRITE_EVICT, TXN_BACK_INVAL})) begin
          if (!need_upd_r) begin
            upd_presence_nxt     = hit_presence_r;
            upd_owner_unique_nxt = 1'b0;
            upd_touch_nxt        = 1'b0;
          end
          need_upd_nxt   = 1'b1;
          upd_poison_nxt = 1'b1;
        end
        if (txn_r == TXN_BACK_INVAL) begin
          lkp_pending_nxt = 1'b1;
          avoid_nxt       = '0;
        end
      end
    end
    if (i_wdata_done) wdata_ok_nxt = 1'b1;

    // Memory write of the tracker this one waits on
    // A write cancelled in its port fails the same way as one that got a memory error
    if (i_bydone || cancel_hit != '0) begin
      wpend_wait_nxt = wait_left;
      if (i_bydone && i_bydone_keep && !is_invalidating) begin
        upd_presence_nxt = upd_presence_nxt | i_bydone_port;

        // Count the writer's clean copy, still owner-unique if the snoop leaves its state unchanged
        upd_owner_unique_nxt = hit_owner_unique_r && !rebuild_r && !i_bydone_err
            && (txn_r == TXN_CLEAN_SHARED || (txn_r == TXN_READ_ONCE && !excl_r));
        if (txn_r == TXN_CLEAN_SHARED) cpl_resp_nxt[RRESP_IS_SHARED] = 1'b1;
      end
      if (wait_failed) bypass_err_nxt = 1'b1;
      if (wait_left == '0 && txn_r == TXN_BACK_INVAL && (wait_failed || bypass_err_r)) begin
        lkp_pending_nxt = 1'b1;
        avoid_nxt       = '0;
      end
      if (wait_left == '0 && (wait_failed || bypass_err_r)) begin
        need_rd_nxt      = 1'b0;
        cpl_on_data_nxt  = 1'b0;
        cpl_pending_nxt  = !(txn_r == TXN_BACK_INVAL);
        cpl_resp_nxt     = {2'b00, RESP_SLVERR};
        cpl_has_data_nxt = 1'b0;
        if (lock_r) begin
          if (!need_upd_r) begin
            upd_presence_nxt     = hit_presence_r;
            upd_owner_unique_nxt = 1'b0;
            upd_touch_nxt        = 1'b0;
          end
          need_upd_nxt     = 1'b1;
          upd_poison_nxt   = 1'b1;
          upd_presence_nxt = upd_presence_nxt & ~requester;
        end
      end else if (wait_left == '0 && lock_r && !need_upd_r && !need_wr_r && !wr_busy_r) begin
        lock_nxt = 1'b0;
      end
    end

    // Drop the lock when the last filter write lands, but not during a rebuild broadcast.
    // This comes after the memory responses, because an error there in the same cycle can
    // queue a poison update that still needs the way.
    if (i_upd_done && !need_upd_nxt && !upd_busy_nxt &&
        !(rebuild_r && (need_snp_nxt || snp_busy_nxt))) begin
      lock_nxt = 1'b0;
    end

    // Port handshakes
    if (i_rdone) wait_rdone_nxt = 1'b0;
    if (i_bdone) begin
      wait_bdone_nxt = 1'b0;
      b_acked_nxt    = 1'b1;
    end

    // A memory-update write retires once its completion has left, and the port keeps its B.
    // Stop counting it as an open write at that point, because no B pulse will reach it and
    // the slice's record of the write takes over until the port's B.
    if (i_cpl_taken && retires_at_b) begin
      wait_bdone_nxt = 1'b0;
      b_acked_nxt    = 1'b1;
    end
    if (i_ahead) begin
      ahead_wb_nxt = i_ahead_wb;
      ahead_wc_nxt = i_ahead_wc;
    end
    if (i_rack) wait_rack_nxt = 1'b0;
    if (i_wack) wait_wack_nxt = 1'b0;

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
      cpl_shared_dyn_nxt = 1'b0;
      cpl_resp_nxt = {2'b00, RESP_OKAY};
      cpl_has_data_nxt = 1'b0;
      bydone_err_nxt = 1'b0;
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
      need_snp_nxt = evict_snoops;
      snp_busy_nxt = 1'b0;
      rebuild_nxt = 1'b0;
      alt_valid_nxt = 1'b0;
      alt_tail_nxt = 1'b0;
      upd_alt_nxt = 1'b0;
      cancel_seen_nxt = '0;
      wpend_wait_nxt = '0;
      bypass_err_nxt = 1'b0;
      need_rd_nxt = 1'b0;
      rd_busy_nxt = 1'b0;
      need_wr_nxt = alloc_bypass && i_alloc.txn != TXN_WRITE_EVICT;
      wr_busy_nxt = 1'b0;
      wdata_ok_nxt = 1'b0;
      need_upd_nxt = 1'b0;
      upd_busy_nxt = 1'b0;
      upd_after_wr_nxt = 1'b0;
      cpl_pending_nxt = alloc_bypass;
      cpl_hold_io_nxt = alloc_bypass;
      cpl_on_data_nxt = 1'b0;
      cpl_at_last_nxt = 1'b0;
      done_nxt = alloc_done;

      // Pass the bypass on at once for a WriteEvict, which leaves memory as it is
      bydone_nxt = alloc_bypass && i_alloc.txn == TXN_WRITE_EVICT;
      clr_pending_nxt = alloc_clears;
      rel_on_rack_nxt = txn_holds_line(alloc.txn) && alloc.port < PORT_W'(NUM_ACE);
      wait_rdone_nxt = 1'b0;
      wait_bdone_nxt = 1'b0;
      b_acked_nxt = 1'b0;
      wait_rack_nxt = i_alloc_valid && txn_holds_line(alloc.txn) && !txn_is_write(alloc.txn) &&
          alloc.port < PORT_W'(NUM_ACE);
      wait_wack_nxt = i_alloc_valid && txn_holds_line(alloc.txn) && txn_is_write(alloc.txn) &&
          alloc.port < PORT_W'(NUM_ACE);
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
      valid_r        <= 1'b0;
      tail_r         <= 1'b0;
      holds_r        <= 1'b0;
      wait_pred_r    <= 1'b0;
      bypass_r       <= 1'b0;
      done_r         <= 1'b0;
      lkp_pending_r  <= 1'b0;
      lkp_busy_r     <= 1'b0;
      lock_r         <= 1'b0;
      avoid_r        <= '0;
      need_snp_r     <= 1'b0;
      snp_busy_r     <= 1'b0;
      wpend_wait_r   <= '0;
      bypass_err_r   <= 1'b0;
      rebuild_r      <= 1'b0;
      alt_valid_r    <= 1'b0;
      alt_tail_r     <= 1'b0;
      upd_alt_r      <= 1'b0;
      cancel_seen_r  <= '0;
      need_rd_r      <= 1'b0;
      rd_busy_r      <= 1'b0;
      need_wr_r      <= 1'b0;
      wr_busy_r      <= 1'b0;
      wdata_ok_r     <= 1'b0;
      need_upd_r     <= 1'b0;
      upd_busy_r     <= 1'b0;
      upd_after_wr_r <= 1'b0;
      cpl_pending_r  <= 1'b0;
      cpl_hold_io_r  <= 1'b0;
      cpl_on_data_r  <= 1'b0;
      cpl_at_last_r  <= 1'b0;
      rel_on_rack_r  <= 1'b0;
      wait_rdone_r   <= 1'b0;
      wait_bdone_r   <= 1'b0;
      b_acked_r      <= 1'b0;
      wait_rack_r    <= 1'b0;
      wait_wack_r    <= 1'b0;
      bydone_r       <= 1'b0;
      clr_pending_r  <= 1'b0;
      exokay_r       <= 1'b0;
    end else begin
      valid_r        <= valid_nxt;
      tail_r         <= tail_nxt;
      holds_r        <= holds_nxt;
      wait_pred_r    <= wait_pred_nxt;
      bypass_r       <= bypass_nxt;
      done_r         <= done_nxt;
      lkp_pending_r  <= lkp_pending_nxt;
      lkp_busy_r     <= lkp_busy_nxt;
      lock_r         <= lock_nxt;
      avoid_r        <= avoid_nxt;
      need_snp_r     <= need_snp_nxt;
      snp_busy_r     <= snp_busy_nxt;
      wpend_wait_r   <= wpend_wait_nxt;
      bypass_err_r   <= bypass_err_nxt;
      rebuild_r      <= rebuild_nxt;
      alt_valid_r    <= alt_valid_nxt;
      alt_tail_r     <= alt_tail_nxt;
      upd_alt_r      <= upd_alt_nxt;
      cancel_seen_r  <= cancel_seen_nxt;
      need_rd_r      <= need_rd_nxt;
      rd_busy_r      <= rd_busy_nxt;
      need_wr_r      <= need_wr_nxt;
      wr_busy_r      <= wr_busy_nxt;
      wdata_ok_r     <= wdata_ok_nxt;
      need_upd_r     <= need_upd_nxt;
      upd_busy_r     <= upd_busy_nxt;
      upd_after_wr_r <= upd_after_wr_nxt;
      cpl_pending_r  <= cpl_pending_nxt;
      cpl_hold_io_r  <= cpl_hold_io_nxt;
      cpl_on_data_r  <= cpl_on_data_nxt;
      cpl_at_last_r  <= cpl_at_last_nxt;
      rel_on_rack_r  <= rel_on_rack_nxt;
      wait_rdone_r   <= wait_rdone_nxt;
      wait_bdone_r   <= wait_bdone_nxt;
      b_acked_r      <= b_acked_nxt;
      wait_rack_r    <= wait_rack_nxt;
      wait_wack_r    <= wait_wack_nxt;
      bydone_r       <= bydone_nxt;
      clr_pending_r  <= clr_pending_nxt;
      exokay_r       <= exokay_nxt;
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
    upd_presence_r     <= upd_presence_nxt;
    upd_owner_unique_r <= upd_owner_unique_nxt;
    upd_poison_r       <= upd_poison_nxt;
    upd_touch_r        <= upd_touch_nxt;
    cpl_shared_dyn_r   <= cpl_shared_dyn_nxt;
    cpl_resp_r         <= cpl_resp_nxt;
    cpl_has_data_r     <= cpl_has_data_nxt;
    bydone_err_r       <= bydone_err_nxt;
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
    o_state.write_open       = o_state.is_mu && !b_acked_r;
    o_state.tail             = tail_r;
    o_state.holds            = holds_r;
    o_state.wait_pred        = wait_pred_r;
    o_state.bypass           = bypass_r;
    o_state.bypass_done      = bypass_r && !need_wr_r && !wr_busy_r && !bydone_r;
    o_state.lock             = lock_r;
    o_state.lock_way         = lock_way_r;
    o_state.avoid            = avoid_r;
    o_state.wpend_wait       = wpend_wait_r;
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
    o_state.upd_line         = upd_alt_r ? alt_line_r : line_r;
    o_state.cancel_hit       = cancel_hit;
    o_state.upd_presence     = upd_presence_r;
    o_state.upd_owner_unique = upd_owner_unique_r;
    o_state.upd_poison       = upd_poison_r;
    o_state.upd_touch        = upd_touch_r;
    o_state.cpl_on_data      = cpl_on_data_r;
    o_state.cpl_at_last      = cpl_at_last_r;
    o_state.cpl_resp         = cpl_resp_r;
    o_state.cpl_has_data     = cpl_has_data_r;
    if (cpl_shared_dyn_r && cpl_resp_r[1:0] == RESP_OKAY) begin
      o_state.cpl_resp[RRESP_IS_SHARED] = (upd_presence_r & ~requester) != '0;
    end

    o_state.req_lkp = lkp_pending_r && !lkp_busy_r && !wait_pred_r;
    o_state.req_snp = need_snp_r;
    o_state.req_rd = need_rd_r && wpend_wait_r == '0;
    o_state.req_wr = need_wr_r && (wdata_ok_r || !is_write_data) && wpend_wait_r == '0;
    o_state.req_upd = need_upd_r && wpend_wait_r == '0
        && !(upd_after_wr_r && (need_wr_r || wr_busy_r));
    o_state.req_cpl = cpl_pending_r && wpend_wait_r == '0 && !(cpl_hold_io_r && io_busy);
    o_state.req_retire = valid_r && !holds_r && !lock_r && !cpl_pending_r && !cpl_on_data_r
        && !wait_rdone_r && !wait_bdone_r && !wait_rack_r && !wait_wack_r && !bydone_r
        && (wdata_ok_r || !is_write_data);

    o_state.req_clr = clr_pending_r;
    o_state.snp_open = need_snp_r || snp_busy_r;

    // Keep the waiting tracker from seeing the write end until its monitor clear is taken
    o_state.bydone = bydone_r && !clr_pending_r;
    o_state.bydone_target = bypass_target_r;
    o_state.bydone_err = bydone_err_r;
    o_state.bydone_keep = txn_r == TXN_WRITE_CLEAN;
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
                   i_grant_retire |-> !holds_r && !lock_r && !need_upd_r && !upd_busy_r
                   && !rd_busy_r && !wr_busy_r && !snp_busy_r);
  a_one_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_grant_cpl |=> !cpl_pending_r && !cpl_on_data_r);
  a_no_completion_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_grant_cpl |-> !wait_rdone_r && !wait_bdone_r);
  a_update_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_upd |-> lock_r);
  a_rbeat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rbeat |-> rd_busy_r);
  a_handover_evict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cmd_valid && (cmd.handover || cmd.reinstall) |-> txn_r == TXN_BACK_INVAL);
  a_handover_other_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r && alt_valid_r |-> alt_line_r != line_r);
  a_write_after_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_wr |-> wpend_wait_r == '0);
  a_mem_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_b |-> wr_busy_r);
  a_no_bdone_at_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bdone |-> wait_bdone_r && !retires_at_b);
  a_wack_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wack |-> wait_wack_r);
  a_exokay_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r && exokay_r |-> excl_r);
  a_clear_before_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bydone_take |-> !clr_pending_r);
`endif

endmodule
