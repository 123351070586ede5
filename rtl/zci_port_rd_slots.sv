// Port read slots and order

module zci_port_rd_slots
  import zci_pkg::*;
#(
    parameter  bit LITE       = 1'b0,
    parameter  int ID_BITS    = ACE_ID_W,
    parameter  int SLOTS      = ACE_RD_SLOTS + DVM_CPL_SLOTS,
    parameter  int RRESP_BITS = RRESP_ACE_W,
    localparam int SW         = $clog2(SLOTS)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_quar,
    input timeout_t i_ack_timeout,

    // New slot
    input  logic               i_al_valid,
    input  logic [ID_BITS-1:0] i_al_id,
    input  logic               i_al_local,
    input  logic               i_al_held,
    input  logic               i_al_snp_hold,
    output logic               o_free_valid,
    output logic [     SW-1:0] o_free_slot,
    output logic               o_free_next,
    output logic [  SLOTS-1:0] o_alloc_match,
    input  logic [ID_BITS-1:0] i_query_id,
    output logic [  SLOTS-1:0] o_query_match,
    output logic [  SLOTS-1:0] o_busy,

    // Request fields of every slot; the IDs are read by the checks only
    input addr_t               i_slot_addr[SLOTS],
    input txn_e                i_slot_txn [SLOTS],
    /* verilator lint_off UNUSEDSIGNAL */
    input logic  [ID_BITS-1:0] i_slot_id  [SLOTS],
    /* verilator lint_on UNUSEDSIGNAL */

    // Completions
    input  logic [NUM_SLICES-1:0] i_cpl_valid,
    input  cpl_t [NUM_SLICES-1:0] i_cpl,
    input  logic [     SLOTS-1:0] i_held_done_set,
    output trk_t                  o_trk          [SLOTS],
    output logic [RRESP_BITS-1:0] o_cresp        [SLOTS],
    output logic [     SLOTS-1:0] o_has_data,
    output logic [     SLOTS-1:0] o_local,
    output logic [     SLOTS-1:0] o_cdone,

    // Same-ID order
    input  logic [SLOTS-1:0] i_last_pick,
    output logic [SLOTS-1:0] o_pending,
    output logic [SLOTS-1:0] o_wait,

    // Fabric and R progress
    input  logic [SLOTS-1:0] i_sent_set,
    output logic [SLOTS-1:0] o_sent,
    input  logic [SLOTS-1:0] i_delivered_set,
    output logic [SLOTS-1:0] o_delivered,

    // Slot release
    input  logic              i_done,
    input  logic     [SW-1:0] i_done_slot,
    input  logic              i_piece_free,
    input  logic     [SW-1:0] i_piece_free_slot,
    input  logic              i_rack,
    input  logic              i_r_drop,
    input  logic              i_hold_owe,
    input  logic              i_late_room,
    input  logic              i_fire_room,
    output logic              o_free_go,
    output logic     [SW-1:0] o_free_sel,
    output logic              o_rack_valid,
    output trk_ref_t          o_rack,
    output logic              o_ack_fire,
    output logic              o_ack_late,
    output logic     [SW-1:0] o_ack_slot,

    // Snoop hold of locally answered reads
    input  logic             i_queued_last,
    input  logic [   SW-1:0] i_queued_slot,
    output logic [SLOTS-1:0] o_snp_hold
);

  logic [SLOTS-1:0]            alloc_vec;
  logic [SLOTS-1:0]            free_vec;
  logic [SLOTS-1:0]            done_set;
  logic                        free_go;
  logic [   SW-1:0]            free_sel;

  // The read side keeps same-ID order itself, so the table's pick is unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        pick_unused;
  logic [   SW-1:0]            pick_slot_unused;
  logic                        fast_unused;
  logic [   SW-1:0]            fast_slot_unused;
  // Reads are presented in order, so no age matrix is kept
  logic [SLOTS-1:0][SLOTS-1:0] older_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  zci_slot_table #(
      .SLOTS  (SLOTS),
      .ID_BITS(ID_BITS),
      .AGE    (1'b0),
      .EARLY  (1'b0),
      .ORDER  (1'b0)
  ) u_slots (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc       (i_al_valid),
      .i_alloc_id    (i_al_id),
      .i_alloc_done  (i_al_local && !i_al_held),
      .o_free_valid  (o_free_valid),
      .o_free_slot   (o_free_slot),
      .o_free_next   (o_free_next),
      .o_alloc_match (o_alloc_match),
      .i_query_id    (i_query_id),
      .o_query_match (o_query_match),
      .i_done_set    (done_set),
      .o_pick_valid  (pick_unused),
      .o_pick_slot   (pick_slot_unused),
      .i_pick_take   (1'b0),
      .o_fast_valid  (fast_unused),
      .o_fast_slot   (fast_slot_unused),
      .i_fast_take   (1'b0),
      .i_release     (1'b0),
      .i_release_slot('0),
      .i_free        (free_go),
      .i_free_slot   (free_sel),
      .o_busy        (o_busy),
      .o_older       (older_unused)
  );

  always_comb begin
    alloc_vec = '0;
    free_vec  = '0;
    if (i_al_valid) alloc_vec[o_free_slot] = 1'b1;
    if (free_go) free_vec[free_sel] = 1'b1;
  end

  // Take completions from both slices
  trk_t                  trk_r      [SLOTS];
  logic [RRESP_BITS-1:0] cresp_r    [SLOTS];
  logic [     SLOTS-1:0] has_data_r;
  logic [     SLOTS-1:0] local_r;
  logic [     SLOTS-1:0] cpl_set;

  always_ff @(posedge i_clk) begin
    if (i_al_valid) local_r[o_free_slot] <= i_al_local;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (i_cpl_valid[s] && !i_cpl[s].is_write) begin
        trk_r[i_cpl[s].slot[SW-1:0]]      <= i_cpl[s].trk;
        cresp_r[i_cpl[s].slot[SW-1:0]]    <= i_cpl[s].resp[RRESP_BITS-1:0];
        has_data_r[i_cpl[s].slot[SW-1:0]] <= i_cpl[s].has_data;
      end
    end
  end

  always_comb begin
    cpl_set = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (i_cpl_valid[s] && !i_cpl[s].is_write) cpl_set[i_cpl[s].slot[SW-1:0]] = 1'b1;
    end
    done_set = cpl_set | i_held_done_set;
  end

  assign o_trk      = trk_r;
  assign o_cresp    = cresp_r;
  assign o_has_data = has_data_r;
  assign o_local    = local_r;

  // Note requests sent to the fabric and slots whose last beat was taken
  logic [SLOTS-1:0] sent_r;
  logic [SLOTS-1:0] delivered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r      <= '0;
      delivered_r <= '0;
    end else begin
      sent_r      <= sent_r | i_sent_set;
      delivered_r <= delivered_r | i_delivered_set;
      if (i_al_valid) begin
        sent_r[o_free_slot]      <= i_sent_set[o_free_slot];
        delivered_r[o_free_slot] <= 1'b0;
      end
    end
  end

  assign o_sent = sent_r;
  assign o_delivered = delivered_r;

  // Keep same-ID order
  // A slot waits for the slot allocated before it with the same ID, and may
  // send its first beat in the cycle after that slot's last beat was picked.
  // The last pick is registered and ends the wait from that register, so that
  // the beat pick does not run into the wait and tail state. A slot allocated
  // in the cycle of its predecessor's last pick therefore waits on it too.
  logic [SLOTS-1:0] tail_r;
  logic [SLOTS-1:0] wait_r;
  logic [SLOTS-1:0] wait_end;
  logic [SLOTS-1:0] last_pick_r;
  logic [SLOTS-1:0] pending_r;
  logic [SLOTS-1:0] cdone_r;
  logic [   SW-1:0] prev_r     [SLOTS];
  logic [SLOTS-1:0] tail_match;
  logic [   SW-1:0] tail_slot;

  always_comb begin
    tail_match = i_al_valid ? o_alloc_match & tail_r & pending_r : '0;
    tail_slot  = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (tail_match[i]) tail_slot = tail_slot | SW'(i);
      wait_end[i] = last_pick_r[prev_r[i]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r      <= '0;
      wait_r      <= '0;
      last_pick_r <= '0;
      pending_r   <= '0;
      cdone_r     <= '0;
    end else begin
      tail_r      <= (tail_r & ~tail_match & ~free_vec) | alloc_vec;
      wait_r      <= wait_r & ~wait_end;
      last_pick_r <= i_last_pick;
      pending_r   <= (pending_r & ~i_last_pick) | alloc_vec;
      cdone_r     <= cdone_r | done_set;
      if (i_al_valid) begin
        wait_r[o_free_slot]  <= |tail_match;
        cdone_r[o_free_slot] <= i_al_local && !i_al_held;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_al_valid) prev_r[o_free_slot] <= tail_slot;
  end

  assign o_pending = pending_r;
  assign o_wait = wait_r & ~wait_end;
  assign o_cdone = cdone_r;

  // RACK order and slot release
  // A missing RACK retires the transaction at its timeout. A quarantined port,
  // or one whose responses are dropped, retires every transaction without one,
  // because the master never saw the data. A held last beat that the master
  // takes after the release was retired that way, so its RACK counts as late.
  logic              ack_fire;
  logic              ack_free;
  logic     [SW-1:0] ack_slot;
  logic              rack_valid_r;
  trk_ref_t          rack_r;

  zci_port_ack #(
      .SLOTS (SLOTS),
      .ACKS  (!LITE),
      .RETIRE(1'b1)
  ) u_ack (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_done     (i_done),
      .i_done_slot(i_done_slot),
      .i_ack      (i_rack),
      .i_timeout  (i_ack_timeout),
      .i_flush    (i_quar || i_r_drop),
      .i_owe      (i_hold_owe),
      .i_late_room(i_late_room),
      .i_fire_room(i_fire_room),
      .o_free     (ack_free),
      .o_free_slot(ack_slot),
      .o_fire     (ack_fire),
      .o_late     (o_ack_late)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rack_valid_r <= 1'b0;
    end else begin
      rack_valid_r <= !LITE && ack_free && !local_r[ack_slot] &&
          txn_holds_line(i_slot_txn[ack_slot]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ack_free) begin
      rack_r.slice <= i_slot_addr[ack_slot][SLICE_BIT];
      rack_r.trk   <= trk_r[ack_slot];
    end
  end

  assign o_rack_valid = rack_valid_r;
  assign o_rack = rack_r;
  assign o_ack_fire = ack_fire;
  assign o_ack_slot = ack_slot;

  // Hold snoops for locally answered reads
  // The hold starts when the last beat enters the R queue, because from then
  // on only the master's RREADY decides when it is taken. It ends at the RACK,
  // at ACK_TIMEOUT cycles after the last beat handshake, or at a flush. Every
  // local answer keeps its slot until then, so the record cannot overflow.
  logic     [SLOTS-1:0] snp_hold_en_r;
  logic     [SLOTS-1:0] snp_hold_r;
  logic     [SLOTS-1:0] snp_hold_nxt;
  logic     [SLOTS-1:0] snp_timed_r;
  logic     [SLOTS-1:0] snp_timed_nxt;
  logic     [SLOTS-1:0] snp_expire;
  timeout_t             snp_now_r;
  timeout_t             snp_deadline_r[SLOTS];

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      snp_expire[i] = snp_timed_r[i] && snp_now_r == snp_deadline_r[i];
    end
  end

  always_comb begin
    snp_hold_nxt  = snp_hold_r & ~snp_expire;
    snp_timed_nxt = snp_timed_r;

    // Start the hold, then arm its limit at the last beat handshake
    if (i_queued_last && snp_hold_en_r[i_queued_slot]) begin
      snp_hold_nxt[i_queued_slot]  = 1'b1;
      snp_timed_nxt[i_queued_slot] = 1'b0;
    end
    if (i_done && snp_hold_nxt[i_done_slot]) snp_timed_nxt[i_done_slot] = i_ack_timeout != '0;

    // End it at the RACK, a retirement or a flush
    if (ack_free) snp_hold_nxt[ack_slot] = 1'b0;
    if (i_quar || i_r_drop || LITE) snp_hold_nxt = '0;
    snp_timed_nxt = snp_timed_nxt & snp_hold_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snp_hold_en_r <= '0;
      snp_hold_r    <= '0;
      snp_timed_r   <= '0;
      snp_now_r     <= '0;
    end else begin
      if (i_quar) snp_hold_en_r <= '0;
      else if (i_al_valid) snp_hold_en_r[o_free_slot] <= i_al_snp_hold && !LITE;
      snp_hold_r  <= snp_hold_nxt;
      snp_timed_r <= snp_timed_nxt;
      snp_now_r   <= snp_now_r + timeout_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_done) snp_deadline_r[i_done_slot] <= snp_now_r + i_ack_timeout;
  end

  assign o_snp_hold = snp_hold_r & ~snp_expire;

  // Free slots one per cycle
  // A piece before the last one of a split may meet a RACK free in the same cycle.
  logic [SLOTS-1:0] free_pend_r;
  logic [SLOTS-1:0] free_pend_nxt;

  always_comb begin
    free_pend_nxt = free_pend_r;
    if (ack_free) free_pend_nxt[ack_slot] = 1'b1;
    if (i_piece_free) free_pend_nxt[i_piece_free_slot] = 1'b1;
    free_sel = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (free_pend_r[i]) free_sel = SW'(i);
    end
    free_go = |free_pend_r;
    if (free_go) free_pend_nxt[free_sel] = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) free_pend_r <= '0;
    else free_pend_r <= free_pend_nxt;
  end

  assign o_free_go  = free_go;
  assign o_free_sel = free_sel;

`ifndef SYNTHESIS
  a_cpl_fabric :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cpl_set & local_r) == '0);
  a_cpl_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cpl_set & ~(o_busy & sent_r)) == '0);
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_cpl_check
    a_cpl_slice :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (i_cpl_valid[s] && !i_cpl[s].is_write) |->
                     i_slot_addr[i_cpl[s].slot[SW-1:0]][SLICE_BIT] == 1'(s));
  end
  a_wait_has_prev :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_al_valid && |tail_match |-> i_slot_id[tail_slot] == i_al_id);
  a_last_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_last_pick));
  a_cpl_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (done_set & (cdone_r | ~pending_r)) == '0);
  a_free_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (free_pend_r & ~o_busy) == '0);
  a_snp_hold_local :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (snp_hold_r & ~(o_busy & local_r & snp_hold_en_r)) == '0);
  a_snp_hold_quar :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_quar |=> snp_hold_r == '0);

  // Count the cycles of each hold since its last beat handshake
  timeout_t snp_age_r  [SLOTS];
  timeout_t snp_limit_r[SLOTS];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (i_done && i_done_slot == SW'(i)) begin
        snp_age_r[i]   <= '0;
        snp_limit_r[i] <= i_ack_timeout;
      end else if (snp_timed_r[i] && snp_age_r[i] != '1) begin
        snp_age_r[i] <= snp_age_r[i] + timeout_t'(1);
      end
    end
  end

  for (genvar g = 0; g < SLOTS; g++) begin : g_snp_hold_check
    a_snp_hold_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     snp_timed_r[g] |-> snp_age_r[g] < snp_limit_r[g]);
    a_snp_hold_delivered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     snp_timed_r[g] |-> snp_hold_r[g] && o_delivered[g]);
  end
`endif

endmodule
