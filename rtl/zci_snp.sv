// Zander-CI snoop engine

module zci_snp
  import zci_pkg::*;
#(
    parameter int ENTRIES_PER_SLICE = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Snoop requests and results, per slice
    input  logic     [NUM_SLICES-1:0] i_req_valid,
    input  snp_req_t [NUM_SLICES-1:0] i_req,
    output logic     [NUM_SLICES-1:0] o_req_ready,
    output logic     [NUM_SLICES-1:0] o_rsp_valid,
    output snp_rsp_t [NUM_SLICES-1:0] o_rsp,

    // ACE port snoop channels
    output logic [NUM_ACE-1:0] o_ac_valid,
    output ac_t  [NUM_ACE-1:0] o_ac,
    input  logic [NUM_ACE-1:0] i_ac_ready,
    input  logic [NUM_ACE-1:0] i_cr_valid,
    input  cr_t  [NUM_ACE-1:0] i_cr,
    input  logic [NUM_ACE-1:0] i_cd_valid,
    input  cd_t  [NUM_ACE-1:0] i_cd,
    output logic [NUM_ACE-1:0] o_cd_ready,

    // Line buffer writes, per slice
    output logic     [NUM_SLICES-1:0] o_lbw_valid,
    output lbuf_wr_t [NUM_SLICES-1:0] o_lbw,
    input  logic     [NUM_SLICES-1:0] i_lbw_ready,

    // DVM snoops from the barrier and DVM unit
    input  logic      i_dvm_valid,
    input  dvm_snp_t  i_dvm,
    output logic      o_dvm_ready,
    output logic      o_dvm_done,
    output ace_mask_t o_dvm_lost,

    // Quarantine, timeout and fault events
    input  logic     [NUM_ACE-1:0] i_quar,
    input  timeout_t               i_snoop_timeout,
    output logic                   o_flt_valid,
    output flt_t                   o_flt
);

  localparam int ENTRIES = NUM_SLICES * ENTRIES_PER_SLICE;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int SLICE_W = $clog2(NUM_SLICES);
  localparam int ACE_W = $clog2(NUM_ACE);
  localparam int CNT_W = BEAT_W + 1;
  localparam int FIFO_DEPTH = 2;
  localparam int FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam logic [FIFO_CNT_W-1:0] FIFO_FULL = FIFO_CNT_W'(FIFO_DEPTH);
  localparam logic [CNT_W-1:0] BEATS = CNT_W'(LINE_BEATS);
  localparam int SLICE_SHIFT = $clog2(ENTRIES_PER_SLICE);

  localparam logic [ENTRIES-1:0] SLICE_MASK = ENTRIES'((1 << ENTRIES_PER_SLICE) - 1);

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [SLICE_W-1:0] slice_t;
  typedef logic [ACE_W-1:0] ace_t;
  typedef logic [CNT_W-1:0] cnt_t;

  if (ENTRIES_PER_SLICE != (1 << SLICE_SHIFT)) begin : g_size_check
    $error("ENTRIES_PER_SLICE must be a power of two");
  end

  // Request table
  logic       [   ENTRIES-1:0]                 valid_r;
  logic       [   ENTRIES-1:0]                 valid_nxt;
  line_addr_t [   ENTRIES-1:0]                 line_r;
  line_addr_t [   ENTRIES-1:0]                 line_nxt;
  snp_e       [   ENTRIES-1:0]                 snoop_r;
  snp_e       [   ENTRIES-1:0]                 snoop_nxt;
  logic       [   ENTRIES-1:0][    PROT_W-1:0] prot_r;
  logic       [   ENTRIES-1:0][    PROT_W-1:0] prot_nxt;
  ace_mask_t  [   ENTRIES-1:0]                 targets_r;
  ace_mask_t  [   ENTRIES-1:0]                 targets_nxt;
  ace_mask_t  [   ENTRIES-1:0]                 sent_r;
  ace_mask_t  [   ENTRIES-1:0]                 sent_nxt;
  ace_mask_t  [   ENTRIES-1:0]                 done_r;
  ace_mask_t  [   ENTRIES-1:0]                 done_nxt;
  snp_rsp_t   [   ENTRIES-1:0]                 result_r;
  snp_rsp_t   [   ENTRIES-1:0]                 result_nxt;
  logic       [   ENTRIES-1:0][   ENTRIES-1:0] older_r;
  logic       [   ENTRIES-1:0][   ENTRIES-1:0] older_nxt;

  // Allocation
  logic       [NUM_SLICES-1:0]                 accept;
  entry_t     [NUM_SLICES-1:0]                 alloc_entry;
  logic       [   ENTRIES-1:0]                 alloc_hit;
  slice_t     [   ENTRIES-1:0]                 alloc_slice;

  // Per-port snoop state
  logic       [   NUM_ACE-1:0]                 ac_valid_r;
  logic       [   NUM_ACE-1:0]                 ac_valid_nxt;
  ac_t        [   NUM_ACE-1:0]                 ac_r;
  ac_t        [   NUM_ACE-1:0]                 ac_nxt;
  logic       [   NUM_ACE-1:0]                 wait_r;
  logic       [   NUM_ACE-1:0]                 wait_nxt;
  logic       [   NUM_ACE-1:0]                 dead_r;
  logic       [   NUM_ACE-1:0]                 dead_nxt;
  logic       [   NUM_ACE-1:0]                 quar_r;
  entry_t     [   NUM_ACE-1:0]                 slot_r;
  entry_t     [   NUM_ACE-1:0]                 slot_nxt;
  slice_t     [   NUM_ACE-1:0]                 slice_r;
  slice_t     [   NUM_ACE-1:0]                 slice_nxt;
  trk_t       [   NUM_ACE-1:0]                 trk_r;
  trk_t       [   NUM_ACE-1:0]                 trk_nxt;
  logic       [   NUM_ACE-1:0]                 cr_seen_r;
  logic       [   NUM_ACE-1:0]                 cr_seen_nxt;
  logic       [   NUM_ACE-1:0]                 xfer_r;
  logic       [   NUM_ACE-1:0]                 xfer_nxt;
  cnt_t       [   NUM_ACE-1:0]                 rx_cnt_r;
  cnt_t       [   NUM_ACE-1:0]                 rx_cnt_nxt;
  cnt_t       [   NUM_ACE-1:0]                 wr_cnt_r;
  cnt_t       [   NUM_ACE-1:0]                 wr_cnt_nxt;
  timeout_t   [   NUM_ACE-1:0]                 elapsed_r;
  timeout_t   [   NUM_ACE-1:0]                 elapsed_nxt;

  // Per-port CD FIFO
  data_t      [   NUM_ACE-1:0][FIFO_DEPTH-1:0] fifo_data_r;
  logic       [   NUM_ACE-1:0]                 fifo_wr_ptr_r;
  logic       [   NUM_ACE-1:0]                 fifo_rd_ptr_r;
  logic       [   NUM_ACE-1:0][FIFO_CNT_W-1:0] fifo_cnt_r;
  logic       [   NUM_ACE-1:0]                 fifo_push;
  logic       [   NUM_ACE-1:0]                 fifo_pop;
  logic       [   NUM_ACE-1:0]                 fifo_keep;

  // Per-port events
  logic       [   NUM_ACE-1:0]                 launch;
  logic       [   NUM_ACE-1:0]                 launch_snoop;
  logic       [   NUM_ACE-1:0]                 launch_dvm;
  logic       [   NUM_ACE-1:0]                 launch_table;
  entry_t     [   NUM_ACE-1:0]                 launch_entry;
  slice_t     [   NUM_ACE-1:0]                 launch_slice;
  logic       [   NUM_ACE-1:0]                 ac_handshake;
  logic       [   NUM_ACE-1:0]                 cd_take;
  logic       [   NUM_ACE-1:0]                 cr_now;
  logic       [   NUM_ACE-1:0]                 cr_any;
  logic       [   NUM_ACE-1:0]                 xfer_now;
  cnt_t       [   NUM_ACE-1:0]                 rx_cnt_now;
  cnt_t       [   NUM_ACE-1:0]                 wr_cnt_now;
  logic       [   NUM_ACE-1:0]                 expired;
  logic       [   NUM_ACE-1:0]                 master_done;
  logic       [   NUM_ACE-1:0]                 port_done;
  logic       [   NUM_ACE-1:0]                 port_timeout;
  logic       [   NUM_ACE-1:0]                 lbw_pop;
  logic       [   NUM_ACE-1:0]                 lbw_held;
  logic       [   NUM_ACE-1:0]                 quar_drop;
  logic       [   NUM_ACE-1:0]                 release_now;
  logic       [   NUM_ACE-1:0]                 gone;
  logic       [   NUM_ACE-1:0]                 skip;

  // Line buffer write arbitration
  logic       [NUM_SLICES-1:0]                 lbw_hold_r;
  ace_t       [NUM_SLICES-1:0]                 lbw_hold_port_r;
  ace_t       [NUM_SLICES-1:0]                 lbw_rr_r;
  ace_t       [NUM_SLICES-1:0]                 lbw_port;

  // Results
  logic       [   ENTRIES-1:0]                 complete;
  logic       [NUM_SLICES-1:0]                 rsp_valid_r;
  snp_rsp_t   [NUM_SLICES-1:0]                 rsp_r;
  logic       [NUM_SLICES-1:0]                 rsp_valid_nxt;
  snp_rsp_t   [NUM_SLICES-1:0]                 rsp_nxt;

  // Fault events
  logic       [   NUM_ACE-1:0]                 flt_err_r;
  logic       [   NUM_ACE-1:0]                 flt_err_nxt;
  logic       [   NUM_ACE-1:0]                 flt_tmo_r;
  logic       [   NUM_ACE-1:0]                 flt_tmo_nxt;
  logic       [   NUM_ACE-1:0]                 flt_cd_r;
  logic       [   NUM_ACE-1:0]                 flt_cd_nxt;
  logic       [   NUM_ACE-1:0]                 flt_take_err;
  logic       [   NUM_ACE-1:0]                 flt_take_tmo;
  ace_t                                        flt_rr_r;
  ace_t                                        flt_rr_nxt;
  logic                                        flt_valid_r;
  logic                                        flt_valid_nxt;
  flt_t                                        flt_r;
  flt_t                                        flt_nxt;

  // Open DVM snoop
  logic                                        dvm_open_r;
  logic                                        dvm_open_nxt;
  dvm_snp_t                                    dvm_r;
  logic                                        dvm_accept;
  logic                                        dvm_finish;
  logic       [   NUM_ACE-1:0]                 dvm_at_r;
  logic       [   NUM_ACE-1:0]                 dvm_at_nxt;
  logic       [   NUM_ACE-1:0]                 dvm_need_r;
  logic       [   NUM_ACE-1:0]                 dvm_need_nxt;
  logic       [   NUM_ACE-1:0]                 dvm_second_r;
  logic       [   NUM_ACE-1:0]                 dvm_second_nxt;
  ace_mask_t                                   dvm_settled_r;
  ace_mask_t                                   dvm_settled_nxt;
  ace_mask_t                                   dvm_lost_r;
  ace_mask_t                                   dvm_lost_nxt;
  logic                                        dvm_done_r;
  ace_mask_t                                   dvm_done_lost_r;

  logic                                        timeout_on;

  assign timeout_on = (i_snoop_timeout != '0);

  // Keep a port out of snoops from its timeout or quarantine until the quarantine is released
  always_comb begin
    for (int p = 0; p < NUM_ACE; p++) begin
      release_now[p] = quar_r[p] && !i_quar[p];
      gone[p] = dead_r[p] || i_quar[p];
      skip[p] = gone[p] && !ac_valid_r[p] && !wait_r[p];
      lbw_held[p] = lbw_hold_r[slice_r[p]] && lbw_hold_port_r[slice_r[p]] == ace_t'(p);
    end
  end

  // Accept into a free entry of the slice partition
  always_comb begin
    alloc_hit   = '0;
    alloc_slice = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      o_req_ready[s] = 1'b0;
      alloc_entry[s] = '0;
      for (int e = ENTRIES_PER_SLICE - 1; e >= 0; e--) begin
        if (!valid_r[s*ENTRIES_PER_SLICE+e]) begin
          o_req_ready[s] = 1'b1;
          alloc_entry[s] = entry_t'(s * ENTRIES_PER_SLICE + e);
        end
      end
      accept[s] = i_req_valid[s] && o_req_ready[s];
      if (accept[s]) begin
        alloc_hit[alloc_entry[s]]   = 1'b1;
        alloc_slice[alloc_entry[s]] = slice_t'(s);
      end
    end
  end

  // Pick the oldest unsent snoop for every idle port
  // ACADDR is the line address, so CD returns beats 0 to 3 in order
  always_comb begin
    for (int p = 0; p < NUM_ACE; p++) begin
      logic [ENTRIES-1:0] cand;
      logic               found;
      logic               idle;

      idle = !ac_valid_r[p] && !wait_r[p] && !gone[p] && !flt_err_r[p] && !flt_tmo_r[p];
      for (int e = 0; e < ENTRIES; e++) begin
        cand[e] = valid_r[e] && targets_r[e][p] && !sent_r[e][p] && !done_r[e][p];
      end

      found           = 1'b0;
      launch_table[p] = 1'b0;
      launch_entry[p] = '0;
      launch_slice[p] = '0;
      ac_nxt[p]       = ac_r[p];
      for (int e = 0; e < ENTRIES; e++) begin
        if (cand[e] && !(|(cand & older_r[e]))) begin
          found = 1'b1;
          launch_table[p] = 1'b1;
          launch_entry[p] = entry_t'(e);
          launch_slice[p] = slice_t'(e >> SLICE_SHIFT);
          ac_nxt[p] = '{addr: {line_r[e], LINE_OFS_W'(0)}, snoop: snoop_r[e], prot: prot_r[e]};
        end
      end

      // Fall back to a request arriving this cycle, which is younger than the table
      for (int s = NUM_SLICES - 1; s >= 0; s--) begin
        if (!launch_table[p] && accept[s] && i_req[s].targets[p]) begin
          found = 1'b1;
          launch_entry[p] = alloc_entry[s];
          launch_slice[p] = slice_t'(s);
          ac_nxt[p] = '{
              addr: {i_req[s].addr[ADDR_W-1:LINE_OFS_W], LINE_OFS_W'(0)},
              snoop: i_req[s].snoop,
              prot: i_req[s].prot
          };
        end
      end

      // A DVM part goes first, so the second part follows the first with no snoop between
      launch_dvm[p] = idle && dvm_need_r[p];
      launch_snoop[p] = idle && found && !dvm_need_r[p];
      launch[p] = launch_dvm[p] || launch_snoop[p];
      if (launch_dvm[p]) begin
        ac_nxt[p] = '{
            addr: dvm_second_r[p] ? dvm_r.addr2 : dvm_r.addr,
            snoop: dvm_r.snoop,
            prot: dvm_r.prot
        };
      end else if (!launch_snoop[p]) begin
        ac_nxt[p] = ac_r[p];
      end
    end
  end

  // Choose the CD source for each slice
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      logic found;

      found       = 1'b0;
      lbw_port[s] = lbw_rr_r[s];
      for (int k = 0; k < NUM_ACE; k++) begin
        ace_t p;

        p = lbw_rr_r[s] + ace_t'(k);
        if (!found && fifo_cnt_r[p] != '0 && slice_r[p] == slice_t'(s) && !gone[p]) begin
          found       = 1'b1;
          lbw_port[s] = p;
        end
      end
      if (lbw_hold_r[s]) begin
        found       = 1'b1;
        lbw_port[s] = lbw_hold_port_r[s];
      end

      o_lbw_valid[s] = found;
      o_lbw[s].trk   = trk_r[lbw_port[s]];
      o_lbw[s].beat  = wr_cnt_r[lbw_port[s]][BEAT_W-1:0];
      o_lbw[s].data  = fifo_data_r[lbw_port[s]][fifo_rd_ptr_r[lbw_port[s]]];
      o_lbw[s].strb  = '1;
      o_lbw[s].fill  = 1'b1;
      o_lbw[s].err   = 1'b0;
    end
  end

  // Pop the CD beat the line buffer took
  always_comb begin
    lbw_pop = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (o_lbw_valid[s] && i_lbw_ready[s]) begin
        lbw_pop[lbw_port[s]] = 1'b1;
      end
    end
  end

  // Track each port through AC, CR and CD
  always_comb begin
    for (int p = 0; p < NUM_ACE; p++) begin
      expired[p] = wait_r[p] && timeout_on && elapsed_r[p] >= i_snoop_timeout;

      // Stop taking CD once the snoop has expired, so that the FIFO drains before the port is dropped
      o_cd_ready[p] = gone[p] ||
          (wait_r[p] && !expired[p] && rx_cnt_r[p] != BEATS &&
           fifo_cnt_r[p] != FIFO_FULL && !(cr_seen_r[p] && !xfer_r[p]));
      ac_handshake[p] = o_ac_valid[p] && i_ac_ready[p];

      // CD beats of a DVM snoop are counted for the timeout and dropped
      cd_take[p] = wait_r[p] && !gone[p] && i_cd_valid[p] && o_cd_ready[p];
      fifo_push[p] = cd_take[p] && !dvm_at_r[p];
      fifo_pop[p] = lbw_pop[p];

      // Drop the open snoop of a gone port. A beat already offered to the line
      // buffer must still be written, so the drop waits for it.
      fifo_keep[p] = lbw_held[p] && !lbw_pop[p];
      quar_drop[p] = gone[p] && (ac_valid_r[p] || wait_r[p]) && !fifo_keep[p];

      cr_now[p] = wait_r[p] && !gone[p] && !cr_seen_r[p] && i_cr_valid[p];
      cr_any[p] = cr_seen_r[p] || cr_now[p];
      xfer_now[p] = cr_seen_r[p] ? xfer_r[p] : i_cr[p].resp[CR_DATA_TRANSFER];
      rx_cnt_now[p] = rx_cnt_r[p] + cnt_t'(cd_take[p]);
      wr_cnt_now[p] = wr_cnt_r[p] + cnt_t'(fifo_pop[p]);
      master_done[p] = cr_any[p] && (!xfer_now[p] || rx_cnt_now[p] == BEATS);

      port_timeout[p] = expired[p] && !gone[p] && !master_done[p] &&
          fifo_cnt_r[p] == FIFO_CNT_W'(fifo_pop[p]);
      port_done[p] = wait_r[p] && !gone[p] && !port_timeout[p] && cr_any[p] &&
          (dvm_at_r[p] ? master_done[p] :
           xfer_now[p] ? wr_cnt_now[p] == BEATS : wr_cnt_now[p] == rx_cnt_now[p]);

      // Next port state
      ac_valid_nxt[p] = ((ac_valid_r[p] && !ac_handshake[p]) || launch[p]) && !quar_drop[p];
      wait_nxt[p] = (wait_r[p] && !port_done[p] && !port_timeout[p] && !quar_drop[p]) ||
          ac_handshake[p];
      dead_nxt[p] = (dead_r[p] || port_timeout[p] || i_quar[p]) && !release_now[p];
      dvm_at_nxt[p] = launch[p] ? launch_dvm[p] : dvm_at_r[p];
      slot_nxt[p] = launch_snoop[p] ? launch_entry[p] : slot_r[p];
      slice_nxt[p] = launch_snoop[p] ? launch_slice[p] : slice_r[p];
      trk_nxt[p] = trk_r[p];
      if (launch_snoop[p]) begin
        trk_nxt[p] = launch_table[p] ? result_r[launch_entry[p]].trk : i_req[launch_slice[p]].trk;
      end

      cr_seen_nxt[p] = ac_handshake[p] ? 1'b0 : cr_any[p];
      xfer_nxt[p]    = ac_handshake[p] ? 1'b0 : xfer_now[p];
      rx_cnt_nxt[p]  = ac_handshake[p] ? '0 : rx_cnt_now[p];
      wr_cnt_nxt[p]  = ac_handshake[p] ? '0 : wr_cnt_now[p];

      // Count cycles from the AC handshake until the master has answered
      elapsed_nxt[p] = elapsed_r[p];
      if (ac_handshake[p]) begin
        elapsed_nxt[p] = timeout_t'(1);
      end else if (wait_r[p] && !master_done[p] && elapsed_r[p] != '1) begin
        elapsed_nxt[p] = elapsed_r[p] + timeout_t'(1);
      end

      // Queue fault events
      flt_err_nxt[p] = (flt_err_r[p] && !flt_take_err[p]) ||
          (cr_now[p] && i_cr[p].resp[CR_ERROR] && !dvm_at_r[p]);
      flt_tmo_nxt[p] = (flt_tmo_r[p] && !flt_take_tmo[p]) || port_timeout[p];
      flt_cd_nxt[p] = port_timeout[p] ? cr_any[p] : flt_cd_r[p];
    end
  end

  // Update the table
  always_comb begin
    valid_nxt   = valid_r;
    line_nxt    = line_r;
    snoop_nxt   = snoop_r;
    prot_nxt    = prot_r;
    targets_nxt = targets_r;
    sent_nxt    = sent_r;
    done_nxt    = done_r;
    result_nxt  = result_r;

    for (int e = 0; e < ENTRIES; e++) begin
      // Allocate
      if (alloc_hit[e]) begin
        valid_nxt[e]          = 1'b1;
        line_nxt[e]           = i_req[alloc_slice[e]].addr[ADDR_W-1:LINE_OFS_W];
        snoop_nxt[e]          = i_req[alloc_slice[e]].snoop;
        prot_nxt[e]           = i_req[alloc_slice[e]].prot;
        targets_nxt[e]        = i_req[alloc_slice[e]].targets;
        sent_nxt[e]           = '0;
        done_nxt[e]           = i_req[alloc_slice[e]].targets & gone;
        result_nxt[e]         = '0;
        result_nxt[e].trk     = i_req[alloc_slice[e]].trk;
        result_nxt[e].timeout = i_req[alloc_slice[e]].targets & gone;
      end else if (valid_r[e]) begin
        // Answer at once for ports that are no longer snooped
        result_nxt[e].timeout = result_r[e].timeout | (targets_r[e] & skip & ~done_r[e]);
        done_nxt[e]           = done_r[e] | (targets_r[e] & skip);
      end

      for (int p = 0; p < NUM_ACE; p++) begin
        if (launch_snoop[p] && launch_entry[p] == entry_t'(e)) begin
          sent_nxt[e][p] = 1'b1;
        end
        if (slot_r[p] == entry_t'(e) && !dvm_at_r[p]) begin
          if (cr_now[p]) begin
            result_nxt[e].kept[p]       = i_cr[p].resp[CR_IS_SHARED];
            result_nxt[e].was_unique[p] = i_cr[p].resp[CR_WAS_UNIQUE];
            result_nxt[e].pass_dirty[p] = i_cr[p].resp[CR_PASS_DIRTY];
            result_nxt[e].data[p]       = i_cr[p].resp[CR_DATA_TRANSFER];
            result_nxt[e].error[p]      = i_cr[p].resp[CR_ERROR];
            result_nxt[e].wpend[p]      = i_cr[p].wpend;
          end
          if (port_done[p]) begin
            done_nxt[e][p] = 1'b1;
          end
          if (port_timeout[p] || quar_drop[p]) begin
            done_nxt[e][p]              = 1'b1;
            result_nxt[e].timeout[p]    = 1'b1;
            result_nxt[e].kept[p]       = 1'b0;
            result_nxt[e].was_unique[p] = 1'b0;
            result_nxt[e].pass_dirty[p] = 1'b0;
            result_nxt[e].data[p]       = 1'b0;
            result_nxt[e].wpend[p]      = 1'b0;
          end
        end
      end
    end

    // Report the oldest finished request of each slice and free its entry
    rsp_valid_nxt = '0;
    rsp_nxt       = rsp_r;
    for (int e = 0; e < ENTRIES; e++) begin
      complete[e] = valid_r[e] && !alloc_hit[e] && (done_nxt[e] == targets_r[e]);
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      logic [ENTRIES-1:0] mine;

      mine = complete & (SLICE_MASK << (s * ENTRIES_PER_SLICE));
      for (int e = 0; e < ENTRIES; e++) begin
        if (mine[e] && !(|(mine & older_r[e]))) begin
          rsp_valid_nxt[s] = 1'b1;
          rsp_nxt[s]       = result_nxt[e];
          valid_nxt[e]     = 1'b0;
        end
      end
    end
  end

  // Send each part of the open DVM snoop to every target, and settle a target
  // when it has answered every part, timed out or left the snoops
  assign o_dvm_ready = !dvm_open_r;
  assign dvm_accept  = i_dvm_valid && !dvm_open_r;

  always_comb begin
    dvm_need_nxt    = dvm_need_r & ~launch_dvm;
    dvm_second_nxt  = dvm_second_r;
    dvm_settled_nxt = dvm_settled_r;
    dvm_lost_nxt    = dvm_lost_r;

    if (dvm_accept) begin
      dvm_need_nxt    = i_dvm.targets;
      dvm_second_nxt  = '0;
      dvm_settled_nxt = '0;
      dvm_lost_nxt    = '0;
    end else if (dvm_open_r) begin
      for (int p = 0; p < NUM_ACE; p++) begin
        if (port_done[p] && dvm_at_r[p]) begin
          if (dvm_r.two_part && !dvm_second_r[p]) begin
            dvm_need_nxt[p]   = 1'b1;
            dvm_second_nxt[p] = 1'b1;
          end else begin
            dvm_settled_nxt[p] = 1'b1;
          end
        end
        if ((dvm_at_r[p] && (port_timeout[p] || quar_drop[p])) || (dvm_need_r[p] && skip[p])) begin
          dvm_need_nxt[p]    = 1'b0;
          dvm_settled_nxt[p] = 1'b1;
          dvm_lost_nxt[p]    = 1'b1;
        end
      end
    end

    dvm_finish   = dvm_open_r && dvm_settled_nxt == dvm_r.targets;
    dvm_open_nxt = (dvm_open_r && !dvm_finish) || dvm_accept;
  end

  // Age matrix; a row holds the entries older than its own
  always_comb begin
    older_nxt = older_r;
    for (int e = 0; e < ENTRIES; e++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (alloc_hit[e]) begin
          older_nxt[e][j] = valid_r[j] || (alloc_hit[j] && alloc_slice[j] < alloc_slice[e]);
        end else if (alloc_hit[j]) begin
          older_nxt[e][j] = 1'b0;
        end
      end
    end
  end

  // Send queued fault events one per cycle
  always_comb begin
    logic found;

    found         = 1'b0;
    flt_valid_nxt = 1'b0;
    flt_nxt       = flt_r;
    flt_rr_nxt    = flt_rr_r;
    flt_take_err  = '0;
    flt_take_tmo  = '0;
    for (int k = 0; k < NUM_ACE; k++) begin
      ace_t p;

      p = flt_rr_r + ace_t'(k);
      if (!found && (flt_err_r[p] || flt_tmo_r[p])) begin
        found         = 1'b1;
        flt_valid_nxt = 1'b1;
        flt_rr_nxt    = p + ace_t'(1);
        flt_nxt.port  = port_t'(p);
        flt_nxt.id    = dvm_at_r[p] ? '0 : id_t'({slice_r[p], trk_r[p]});
        flt_nxt.addr  = ac_r[p].addr;
        if (flt_err_r[p]) begin
          flt_nxt.code = SYN_CR_ERROR;
          flt_nxt.chan = CHAN_CR;
          flt_take_err[p] = 1'b1;
        end else begin
          flt_nxt.code = SYN_SNOOP_TIMEOUT;
          flt_nxt.chan = flt_cd_r[p] ? CHAN_CD : CHAN_CR;
          flt_take_tmo[p] = 1'b1;
        end
      end
    end
  end

  // Table registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      sent_r    <= '0;
      done_r    <= '0;
      targets_r <= '0;
      older_r   <= '0;
    end else begin
      valid_r   <= valid_nxt;
      sent_r    <= sent_nxt;
      done_r    <= done_nxt;
      targets_r <= targets_nxt;
      older_r   <= older_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    line_r   <= line_nxt;
    snoop_r  <= snoop_nxt;
    prot_r   <= prot_nxt;
    result_r <= result_nxt;
  end

  // Port registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ac_valid_r <= '0;
      wait_r     <= '0;
      dead_r     <= '0;
      quar_r     <= '0;
      slot_r     <= '0;
      slice_r    <= '0;
      trk_r      <= '0;
      cr_seen_r  <= '0;
      xfer_r     <= '0;
      rx_cnt_r   <= '0;
      wr_cnt_r   <= '0;
      elapsed_r  <= '0;
      dvm_at_r   <= '0;
    end else begin
      ac_valid_r <= ac_valid_nxt;
      wait_r     <= wait_nxt;
      dead_r     <= dead_nxt;
      quar_r     <= i_quar;
      slot_r     <= slot_nxt;
      slice_r    <= slice_nxt;
      trk_r      <= trk_nxt;
      cr_seen_r  <= cr_seen_nxt;
      xfer_r     <= xfer_nxt;
      rx_cnt_r   <= rx_cnt_nxt;
      wr_cnt_r   <= wr_cnt_nxt;
      elapsed_r  <= elapsed_nxt;
      dvm_at_r   <= dvm_at_nxt;
    end
  end

  // DVM registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dvm_open_r    <= 1'b0;
      dvm_need_r    <= '0;
      dvm_second_r  <= '0;
      dvm_settled_r <= '0;
      dvm_lost_r    <= '0;
      dvm_done_r    <= 1'b0;
    end else begin
      dvm_open_r    <= dvm_open_nxt;
      dvm_need_r    <= dvm_need_nxt;
      dvm_second_r  <= dvm_second_nxt;
      dvm_settled_r <= dvm_settled_nxt;
      dvm_lost_r    <= dvm_lost_nxt;
      dvm_done_r    <= dvm_finish;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dvm_accept) begin
      dvm_r <= i_dvm;
    end
    dvm_done_lost_r <= dvm_lost_nxt;
  end

  always_ff @(posedge i_clk) begin
    ac_r <= ac_nxt;
  end

  // CD FIFOs
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_ACE; p++) begin
      if (!i_rst_n) begin
        fifo_wr_ptr_r[p] <= 1'b0;
        fifo_rd_ptr_r[p] <= 1'b0;
        fifo_cnt_r[p]    <= '0;
      end else if (gone[p]) begin
        // Discard the beats of a dropped snoop except one held at the line buffer
        fifo_rd_ptr_r[p] <= fifo_rd_ptr_r[p] ^ fifo_pop[p];
        fifo_wr_ptr_r[p] <= fifo_rd_ptr_r[p] ^ fifo_pop[p] ^ fifo_keep[p];
        fifo_cnt_r[p]    <= FIFO_CNT_W'(fifo_keep[p]);
      end else begin
        if (fifo_push[p]) begin
          fifo_wr_ptr_r[p] <= !fifo_wr_ptr_r[p];
        end
        if (fifo_pop[p]) begin
          fifo_rd_ptr_r[p] <= !fifo_rd_ptr_r[p];
        end
        fifo_cnt_r[p] <= fifo_cnt_r[p] + FIFO_CNT_W'(fifo_push[p]) - FIFO_CNT_W'(fifo_pop[p]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_ACE; p++) begin
      if (fifo_push[p]) begin
        fifo_data_r[p][fifo_wr_ptr_r[p]] <= i_cd[p].data;
      end
    end
  end

  // Line buffer arbitration registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lbw_hold_r      <= '0;
      lbw_hold_port_r <= '0;
      lbw_rr_r        <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        lbw_hold_r[s]      <= o_lbw_valid[s] && !i_lbw_ready[s];
        lbw_hold_port_r[s] <= lbw_port[s];
        if (o_lbw_valid[s] && i_lbw_ready[s]) begin
          lbw_rr_r[s] <= lbw_port[s] + ace_t'(1);
        end
      end
    end
  end

  // Result and fault outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= '0;
      flt_valid_r <= 1'b0;
      flt_err_r   <= '0;
      flt_tmo_r   <= '0;
      flt_cd_r    <= '0;
      flt_rr_r    <= '0;
    end else begin
      rsp_valid_r <= rsp_valid_nxt;
      flt_valid_r <= flt_valid_nxt;
      flt_err_r   <= flt_err_nxt;
      flt_tmo_r   <= flt_tmo_nxt;
      flt_cd_r    <= flt_cd_nxt;
      flt_rr_r    <= flt_rr_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_r <= rsp_nxt;
    flt_r <= flt_nxt;
  end

  assign o_ac_valid  = ac_valid_r & ~gone;
  assign o_ac        = ac_r;
  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp       = rsp_r;
  assign o_flt_valid = flt_valid_r;
  assign o_flt       = flt_r;
  assign o_dvm_done  = dvm_done_r;
  assign o_dvm_lost  = dvm_done_lost_r;

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_ACE; p++) begin : g_port_checks
    a_ac_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ac_valid[p] && !i_ac_ready[p] |=> (o_ac_valid[p] && $stable(
        o_ac[p]
    )) || i_quar[p]);
    a_one_snoop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ac_valid_r[p] && wait_r[p]));
    a_no_snoop_to_dead :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dead_r[p] |-> !ac_valid_r[p] && (!wait_r[p] || lbw_held[p]));
    a_gone_silent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        gone[p] |-> !o_ac_valid[p] && !launch[p] && !fifo_push[p] && !cr_now[p]);
    a_gone_flushed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        gone[p] && !fifo_keep[p] |=> fifo_cnt_r[p] == '0);
    a_release_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        release_now[p] |-> !ac_valid_r[p] && !wait_r[p]);
    a_cr_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_cr_valid[p] && !gone[p] |-> wait_r[p] && !cr_seen_r[p]);
    a_fifo_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_cnt_r[p] <= FIFO_FULL);
    a_beat_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wr_cnt_r[p] <= rx_cnt_r[p] && rx_cnt_r[p] <= BEATS);
    a_slot_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (ac_valid_r[p] || wait_r[p]) && !dvm_at_r[p] |-> valid_r[slot_r[p]] && sent_r[slot_r[p]][p]);
    a_dvm_launch_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) launch_dvm[p] |-> dvm_open_r);
    a_dvm_part_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dvm_at_r[p] && (ac_valid_r[p] || wait_r[p]) |-> dvm_open_r && !fifo_push[p]);
    a_dvm_second :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) dvm_second_r[p] |-> dvm_r.two_part);
  end

  a_dvm_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dvm_valid && !o_dvm_ready |=> i_dvm_valid && $stable(
      i_dvm
  ));
  a_dvm_done_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dvm_done |-> !dvm_open_r);
  a_dvm_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dvm_done |=> !o_dvm_done);
  a_dvm_masks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dvm_open_r |-> ((dvm_need_r | dvm_settled_r | dvm_lost_r) & ~dvm_r.targets) == '0 &&
      (dvm_lost_r & ~dvm_settled_r) == '0);

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_checks
    a_lbw_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_lbw_valid[s] && !i_lbw_ready[s] |=> o_lbw_valid[s] && $stable(
        o_lbw[s]
    ));
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry_checks
    a_masks_in_targets :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[e] |-> (sent_r[e] & ~targets_r[e]) == '0 && (done_r[e] & ~targets_r[e]) == '0);
    a_age_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[e] |-> !older_r[e][e]);
  end
`endif

endmodule
