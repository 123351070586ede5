// Tracker entry queue steps and write-pending wait

module zci_trk_entry_queue
  import zci_pkg::*;
  import zci_trk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Allocation, with the flow flags decided before the late allocation select
    input logic       i_alloc_valid,
    input logic       i_alloc_any,
    input logic       i_load,
    // Only the type and port of an allocation are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input trk_alloc_t i_alloc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       i_alloc_bypass,
    input logic       i_alloc_write,
    input logic       i_alloc_clears,
    input logic       i_alloc_bydone,
    input logic       i_evict_snoops,

    // Decision addressed to this tracker
    input logic     i_cmd_valid,
    // The lookup, lock and chain fields of a decision are for the rest of the entry
    /* verilator lint_off UNUSEDSIGNAL */
    input trk_cmd_t i_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     i_victim_exokay,

    // Grants and events
    input logic i_bypass_start,
    input logic i_grant_snp,
    input logic i_grant_rd,
    input logic i_grant_wr,
    input logic i_grant_upd,
    input logic i_grant_cpl,
    input logic i_upd_done,
    input logic i_cpl_taken,
    input logic i_cpl_direct,
    input logic i_rbeat,
    input logic i_rbeat_last,
    input logic i_mem_b,
    input logic i_mem_b_err,
    input logic i_wdata_done,
    input logic i_rdone,
    input logic i_bdone,
    input logic i_rack,
    input logic i_wack,

    // Write-pending bypass and the writes of this line cancelled in their ports
    input logic      i_bypass,
    input logic      i_bydone,
    input ace_mask_t i_bydone_port,
    input logic      i_bydone_err,
    input logic      i_bydone_keep,
    input logic      i_bydone_take,
    input logic      i_grant_clr,
    input ace_mask_t i_wcancel,

    // Fields of the entry
    input txn_e      i_txn,
    input port_t     i_port,
    input logic      i_excl,
    input logic      i_lock,
    input ace_mask_t i_hit_presence,
    input logic      i_hit_owner_unique,
    input logic      i_rebuild,

    output trk_queue_t o_queue,

    // Filter write and snoop left open by the events of this cycle, before any allocation
    output logic o_upd_idle,
    output logic o_snp_open
);

  // Queue flags
  logic                        need_snp_r;
  logic                        snp_busy_r;
  logic                        need_rd_r;
  logic                        rd_busy_r;
  logic                        need_wr_r;
  logic                        wr_busy_r;
  logic                        wdata_ok_r;
  trk_upd_t                    upd_r;
  logic                        upd_busy_r;
  logic                        upd_after_wr_r;
  logic                        upd_alt_r;
  logic                        cpl_pending_r;
  logic                        cpl_hold_io_r;
  logic                        cpl_on_data_r;
  logic                        cpl_at_last_r;
  logic                        cpl_shared_dyn_r;
  logic      [RRESP_ACE_W-1:0] cpl_resp_r;
  logic                        cpl_has_data_r;

  // Port handshakes still owed
  logic                        rel_on_rack_r;
  logic                        wait_rdone_r;
  logic                        wait_bdone_r;
  logic                        b_acked_r;
  logic                        wait_rack_r;
  logic                        wait_wack_r;

  // Write-pending wait
  ace_mask_t                   cancel_seen_r;
  ace_mask_t                   wpend_wait_r;
  logic                        bypass_err_r;
  logic                        bydone_r;
  logic                        bydone_err_r;
  logic                        clr_pending_r;

  // Next-state copies
  logic                        need_snp_nxt;
  logic                        snp_busy_nxt;
  logic                        need_rd_nxt;
  logic                        rd_busy_nxt;
  logic                        need_wr_nxt;
  logic                        wr_busy_nxt;
  logic                        wdata_ok_nxt;
  trk_upd_t                    upd_nxt;
  logic                        upd_busy_nxt;
  logic                        upd_after_wr_nxt;
  logic                        upd_alt_nxt;
  logic                        cpl_pending_nxt;
  logic                        cpl_hold_io_nxt;
  logic                        cpl_on_data_nxt;
  logic                        cpl_at_last_nxt;
  logic                        cpl_shared_dyn_nxt;
  logic      [RRESP_ACE_W-1:0] cpl_resp_nxt;
  logic                        cpl_has_data_nxt;
  logic                        rel_on_rack_nxt;
  logic                        wait_rdone_nxt;
  logic                        wait_bdone_nxt;
  logic                        b_acked_nxt;
  logic                        wait_rack_nxt;
  logic                        wait_wack_nxt;
  ace_mask_t                   cancel_seen_nxt;
  ace_mask_t                   wpend_wait_nxt;
  logic                        bypass_err_nxt;
  logic                        bydone_nxt;
  logic                        bydone_err_nxt;
  logic                        clr_pending_nxt;

  logic                        is_write_data;
  logic                        is_invalidating;
  logic                        wpend_idle;
  ace_mask_t                   wait_left;
  ace_mask_t                   cancel_hit;
  logic                        wait_event;
  logic                        wait_failed;
  logic                        wait_fail;
  logic                        io_busy;
  logic                        beat_fires_cpl;
  logic                        retires_at_b;

  // Queue a poison write of the locked way, over the fields of a write already queued
  function automatic trk_upd_t poison_write(trk_upd_t current, logic queued, ace_mask_t presence);
    trk_upd_t result;
    result = current;
    if (!queued) begin
      result.presence     = presence;
      result.owner_unique = 1'b0;
      result.touch        = 1'b0;
    end
    result.need   = 1'b1;
    result.poison = 1'b1;
    return result;
  endfunction

  assign is_write_data   = txn_has_wdata(i_txn);
  assign is_invalidating = txn_invalidates(i_txn);
  assign io_busy         = need_wr_r || wr_busy_r || upd_r.need || upd_busy_r;
  assign beat_fires_cpl  = i_rbeat && cpl_on_data_r && (!cpl_at_last_r || i_rbeat_last);
  assign retires_at_b    = txn_retires_at_b(i_txn) && i_port < PORT_W'(NUM_ACE);
  assign wpend_idle      = wpend_wait_r == '0;
  assign cancel_hit      = wpend_wait_r & cancel_seen_r;
  assign wait_left       = wpend_wait_r & ~(i_bydone ? i_bydone_port : '0) & ~cancel_hit;
  assign wait_failed     = (i_bydone && i_bydone_err) || cancel_hit != '0;

  // A write cancelled in its port fails the same way as one that got a memory error
  assign wait_event      = i_bydone || cancel_hit != '0;
  assign wait_fail       = wait_left == '0 && (wait_failed || bypass_err_r);

  always_comb begin
    need_snp_nxt       = need_snp_r;
    snp_busy_nxt       = snp_busy_r;
    need_rd_nxt        = need_rd_r;
    rd_busy_nxt        = rd_busy_r;
    need_wr_nxt        = need_wr_r;
    wr_busy_nxt        = wr_busy_r;
    wdata_ok_nxt       = wdata_ok_r;
    upd_nxt            = upd_r;
    upd_busy_nxt       = upd_busy_r;
    upd_after_wr_nxt   = upd_after_wr_r;
    upd_alt_nxt        = upd_alt_r;
    cpl_pending_nxt    = cpl_pending_r;
    cpl_hold_io_nxt    = cpl_hold_io_r;
    cpl_on_data_nxt    = cpl_on_data_r;
    cpl_at_last_nxt    = cpl_at_last_r;
    cpl_shared_dyn_nxt = cpl_shared_dyn_r;
    cpl_resp_nxt       = cpl_resp_r;
    cpl_has_data_nxt   = cpl_has_data_r;
    rel_on_rack_nxt    = rel_on_rack_r;
    wait_rdone_nxt     = wait_rdone_r;
    wait_bdone_nxt     = wait_bdone_r;
    b_acked_nxt        = b_acked_r;
    wait_rack_nxt      = wait_rack_r;
    wait_wack_nxt      = wait_wack_r;
    cancel_seen_nxt    = cancel_seen_r | i_wcancel;
    wpend_wait_nxt     = wpend_wait_r;
    bypass_err_nxt     = bypass_err_r;
    bydone_nxt         = bydone_r && !i_bydone_take;
    bydone_err_nxt     = bydone_err_r;
    clr_pending_nxt    = clr_pending_r && !i_grant_clr;

    // Apply a decision
    if (i_cmd_valid) begin
      if (i_cmd.snp_done) snp_busy_nxt = 1'b0;
      if (i_cmd.snoop) begin
        need_snp_nxt = !i_cmd.snoop_direct;
        snp_busy_nxt = i_cmd.snoop_direct;
      end

      // Write the filter entry of the failed line that a hand-over leaves, and start the
      // victim line without the waits of the failed one
      if (i_cmd.handover) begin
        upd_alt_nxt     = 1'b1;
        wpend_wait_nxt  = '0;
        cancel_seen_nxt = '0;
        bypass_err_nxt  = 1'b0;
      end
      if (i_cmd.mem_rd) begin
        need_rd_nxt = !i_cmd.mem_rd_direct;
        rd_busy_nxt = i_cmd.mem_rd_direct;
      end
      if (i_cmd.mem_wr) need_wr_nxt = 1'b1;
      if (i_cmd.upd) begin
        upd_nxt.need         = 1'b1;
        upd_after_wr_nxt     = i_cmd.upd_after_wr;
        upd_nxt.presence     = i_cmd.presence;
        upd_nxt.owner_unique = i_cmd.owner_unique;
        upd_nxt.poison       = i_cmd.poison;
        upd_nxt.touch        = i_cmd.touch;
      end
      if (i_cmd.cpl || i_cmd.cpl_on_data) begin
        cpl_resp_nxt       = i_cmd.resp;
        cpl_has_data_nxt   = i_cmd.has_data;
        cpl_hold_io_nxt    = i_cmd.cpl_hold_io;
        cpl_shared_dyn_nxt = i_cmd.cpl_shared_dyn;
      end
      if (i_cmd.cpl) begin
        cpl_pending_nxt = !i_cmd.cpl_direct;
        if (i_cmd.cpl_direct) wait_rdone_nxt = 1'b1;
      end
      if (i_cmd.cpl_on_data) begin
        cpl_on_data_nxt = 1'b1;
        cpl_at_last_nxt = i_cmd.cpl_at_last;
      end
      if (i_cmd.wpend_wait != '0) wpend_wait_nxt = i_cmd.wpend_wait;

      // Clear the monitors through the clear port for an exclusive write that passes at its
      // victim check, because the lookup decision that held it left them alone
      if (i_victim_exokay && txn_is_write(i_txn)) clr_pending_nxt = 1'b1;
    end

    // Start a bypassing write ahead of the tracker that waits for it
    if (i_bypass_start) begin
      need_wr_nxt      = i_txn != TXN_WRITE_EVICT;
      cpl_pending_nxt  = 1'b1;
      cpl_hold_io_nxt  = 1'b1;
      cpl_resp_nxt     = {2'b00, RESP_OKAY};
      cpl_has_data_nxt = 1'b0;
      clr_pending_nxt  = i_txn inside {TXN_WRITE_BACK, TXN_WRITE_CLEAN};
      if (i_txn == TXN_WRITE_EVICT) begin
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
      upd_nxt.need = 1'b0;
      upd_busy_nxt = 1'b1;
    end
    if (i_grant_cpl) begin
      cpl_pending_nxt = 1'b0;
      if (!txn_is_write(i_txn)) wait_rdone_nxt = 1'b1;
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
      if (i_bypass) begin
        bydone_nxt     = 1'b1;
        bydone_err_nxt = i_mem_b_err;
      end
      if (i_mem_b_err) begin
        if (is_write_data) cpl_resp_nxt[1:0] = RESP_SLVERR;

        // A hand-over's way holds the line it handed over, so a failed eviction write is
        // left to the lookup and never poisons that way
        if (i_lock && !(i_txn inside {TXN_WRITE_EVICT, TXN_BACK_INVAL})) begin
          upd_nxt = poison_write(upd_nxt, upd_r.need, i_hit_presence);
        end
      end
    end
    if (i_wdata_done) wdata_ok_nxt = 1'b1;

    // Memory write of the tracker this one waits on
    if (wait_event) begin
      wpend_wait_nxt = wait_left;
      if (i_bydone && i_bydone_keep && !is_invalidating) begin
        upd_nxt.presence = upd_nxt.presence | i_bydone_port;

        // Count the writer's clean copy, still owner-unique if the snoop leaves its state unchanged
        upd_nxt.owner_unique = i_hit_owner_unique && !i_rebuild && !i_bydone_err
            && (i_txn == TXN_CLEAN_SHARED || (i_txn == TXN_READ_ONCE && !i_excl));
        if (i_txn == TXN_CLEAN_SHARED) cpl_resp_nxt[RRESP_IS_SHARED] = 1'b1;
      end
      if (wait_failed) bypass_err_nxt = 1'b1;
      if (wait_fail) begin
        need_rd_nxt      = 1'b0;
        cpl_on_data_nxt  = 1'b0;
        cpl_pending_nxt  = !(i_txn == TXN_BACK_INVAL);
        cpl_resp_nxt     = {2'b00, RESP_SLVERR};
        cpl_has_data_nxt = 1'b0;
        if (i_lock) begin
          upd_nxt          = poison_write(upd_nxt, upd_r.need, i_hit_presence);
          upd_nxt.presence = upd_nxt.presence & ~port_mask(i_port);
        end
      end
    end

    // Open steps seen by the lock release of this cycle
    o_upd_idle = !upd_nxt.need && !upd_busy_nxt;
    o_snp_open = need_snp_nxt || snp_busy_nxt;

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
    if (i_rack) wait_rack_nxt = 1'b0;
    if (i_wack) wait_wack_nxt = 1'b0;

    // Load the payload of a new tracker
    if (i_load) begin
      cpl_shared_dyn_nxt = 1'b0;
      cpl_resp_nxt       = {2'b00, RESP_OKAY};
      cpl_has_data_nxt   = 1'b0;
      bydone_err_nxt     = 1'b0;
    end

    // Allocate
    if (i_alloc_any) begin
      need_snp_nxt = i_evict_snoops;
      snp_busy_nxt = 1'b0;
      need_rd_nxt = 1'b0;
      rd_busy_nxt = 1'b0;
      need_wr_nxt = i_alloc_write;
      wr_busy_nxt = 1'b0;
      wdata_ok_nxt = 1'b0;
      upd_nxt.need = 1'b0;
      upd_busy_nxt = 1'b0;
      upd_after_wr_nxt = 1'b0;
      upd_alt_nxt = 1'b0;
      cpl_pending_nxt = i_alloc_bypass;
      cpl_hold_io_nxt = i_alloc_bypass;
      cpl_on_data_nxt = 1'b0;
      cpl_at_last_nxt = 1'b0;
      rel_on_rack_nxt = txn_holds_line(i_alloc.txn) && i_alloc.port < PORT_W'(NUM_ACE);
      wait_rdone_nxt = 1'b0;
      wait_bdone_nxt = 1'b0;
      b_acked_nxt = 1'b0;
      wait_rack_nxt = i_alloc_valid && txn_holds_line(i_alloc.txn) && !txn_is_write(i_alloc.txn) &&
          i_alloc.port < PORT_W'(NUM_ACE);
      wait_wack_nxt = i_alloc_valid && txn_holds_line(i_alloc.txn) && txn_is_write(i_alloc.txn) &&
          i_alloc.port < PORT_W'(NUM_ACE);
      cancel_seen_nxt = '0;
      wpend_wait_nxt = '0;
      bypass_err_nxt = 1'b0;

      // Pass the bypass on at once for a WriteEvict, which leaves memory as it is
      bydone_nxt = i_alloc_bydone;
      clr_pending_nxt = i_alloc_clears;
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      need_snp_r     <= 1'b0;
      snp_busy_r     <= 1'b0;
      need_rd_r      <= 1'b0;
      rd_busy_r      <= 1'b0;
      need_wr_r      <= 1'b0;
      wr_busy_r      <= 1'b0;
      wdata_ok_r     <= 1'b0;
      upd_r.need     <= 1'b0;
      upd_busy_r     <= 1'b0;
      upd_after_wr_r <= 1'b0;
      upd_alt_r      <= 1'b0;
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
      cancel_seen_r  <= '0;
      wpend_wait_r   <= '0;
      bypass_err_r   <= 1'b0;
      bydone_r       <= 1'b0;
      clr_pending_r  <= 1'b0;
    end else begin
      need_snp_r     <= need_snp_nxt;
      snp_busy_r     <= snp_busy_nxt;
      need_rd_r      <= need_rd_nxt;
      rd_busy_r      <= rd_busy_nxt;
      need_wr_r      <= need_wr_nxt;
      wr_busy_r      <= wr_busy_nxt;
      wdata_ok_r     <= wdata_ok_nxt;
      upd_r.need     <= upd_nxt.need;
      upd_busy_r     <= upd_busy_nxt;
      upd_after_wr_r <= upd_after_wr_nxt;
      upd_alt_r      <= upd_alt_nxt;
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
      cancel_seen_r  <= cancel_seen_nxt;
      wpend_wait_r   <= wpend_wait_nxt;
      bypass_err_r   <= bypass_err_nxt;
      bydone_r       <= bydone_nxt;
      clr_pending_r  <= clr_pending_nxt;
    end
  end

  // Payload fields, meaningful only under the flags above
  always_ff @(posedge i_clk) begin
    {upd_r.presence, upd_r.owner_unique, upd_r.poison, upd_r.touch} <= {
      upd_nxt.presence, upd_nxt.owner_unique, upd_nxt.poison, upd_nxt.touch
    };
    cpl_shared_dyn_r <= cpl_shared_dyn_nxt;
    cpl_resp_r <= cpl_resp_nxt;
    cpl_has_data_r <= cpl_has_data_nxt;
    bydone_err_r <= bydone_err_nxt;
  end

  // Steps seen by the rest of the entry
  always_comb begin
    o_queue.need_snp     = need_snp_r;
    o_queue.snp_busy     = snp_busy_r;
    o_queue.need_rd      = need_rd_r;
    o_queue.rd_busy      = rd_busy_r;
    o_queue.need_wr      = need_wr_r;
    o_queue.wr_busy      = wr_busy_r;
    o_queue.upd          = upd_r;
    o_queue.upd_busy     = upd_busy_r;
    o_queue.upd_alt      = upd_alt_r;
    o_queue.io_busy      = io_busy;
    o_queue.cpl_on_data  = cpl_on_data_r;
    o_queue.cpl_at_last  = cpl_at_last_r;
    o_queue.cpl_resp     = cpl_resp_r;
    o_queue.cpl_has_data = cpl_has_data_r;
    if (cpl_shared_dyn_r && cpl_resp_r[1:0] == RESP_OKAY) begin
      o_queue.cpl_resp[RRESP_IS_SHARED] = (upd_r.presence & ~port_mask(i_port)) != '0;
    end
    o_queue.b_acked = b_acked_r;
    o_queue.ack_wait = rel_on_rack_r && (wait_rack_r || wait_wack_r);
    o_queue.port_idle = !cpl_pending_r && !cpl_on_data_r && !wait_rdone_r && !wait_bdone_r
        && !wait_rack_r && !wait_wack_r && (wdata_ok_r || !is_write_data);
    o_queue.req_rd = need_rd_r && wpend_idle;
    o_queue.req_wr = need_wr_r && (wdata_ok_r || !is_write_data) && wpend_idle;
    o_queue.req_upd = upd_r.need && wpend_idle && !(upd_after_wr_r && (need_wr_r || wr_busy_r));
    o_queue.req_cpl = cpl_pending_r && wpend_idle && !(cpl_hold_io_r && io_busy);
    o_queue.wpend_wait = wpend_wait_r;
    o_queue.cancel_hit = cancel_hit;
    o_queue.wait_event = wait_event;
    o_queue.wait_done = wait_left == '0;
    o_queue.wait_fail = wait_fail;
    o_queue.bydone = bydone_r;
    o_queue.bydone_err = bydone_err_r;
    o_queue.clr_pending = clr_pending_r;
  end

`ifndef SYNTHESIS
  a_one_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_grant_cpl |=> !cpl_pending_r && !cpl_on_data_r);
  a_no_completion_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_grant_cpl |-> !wait_rdone_r && !wait_bdone_r);
  a_rbeat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rbeat |-> rd_busy_r);
  a_mem_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_b |-> wr_busy_r);
  a_no_bdone_at_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bdone |-> wait_bdone_r && !retires_at_b);
  a_wack_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wack |-> wait_wack_r);
  a_write_after_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_wr |-> wpend_wait_r == '0);
  a_clear_before_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bydone_take |-> !clr_pending_r);
`endif

endmodule
