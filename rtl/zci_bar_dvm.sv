// Zander-CI barrier and DVM unit

module zci_bar_dvm
  import zci_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Barrier pairs, per port
    input  logic [NUM_PORTS-1:0] i_bar_ready,
    output logic [NUM_PORTS-1:0] o_bar_done,

    // DVM requests, per ACE port
    input  logic     [NUM_ACE-1:0] i_dvm_valid,
    input  dvm_req_t [NUM_ACE-1:0] i_dvm,
    output logic     [NUM_ACE-1:0] o_dvm_ready,
    output logic     [NUM_ACE-1:0] o_dvm_done,
    input  logic     [NUM_ACE-1:0] i_dvm_cpl,

    // DVM snoops to the snoop engine
    output logic      o_snp_valid,
    output dvm_snp_t  o_snp,
    input  logic      i_snp_ready,
    input  logic      i_snp_done,
    input  ace_mask_t i_snp_lost,

    // Containment
    input  logic     [NUM_ACE-1:0] i_quar,
    input  logic     [NUM_ACE-1:0] i_port_wait,
    input  logic     [NUM_ACE-1:0] i_ar_wait,
    input  timeout_t               i_dvm_timeout,
    input  timeout_t               i_snoop_timeout,
    output logic                   o_flt_valid,
    output flt_t                   o_flt
);

  localparam int ACE_W = $clog2(NUM_ACE);
  localparam int ENTRIES = NUM_ACE * NUM_ACE;
  localparam ace_mask_t ONE = ace_mask_t'(1);

  typedef logic [ACE_W-1:0] ace_t;

  // Barrier pairs
  logic      [NUM_PORTS-1:0]              low_r;
  logic      [NUM_PORTS-1:0]              low_nxt;
  logic      [NUM_PORTS-1:0]              bar_fire;
  logic      [NUM_PORTS-1:0]              bar_done_r;

  // Snoop slot
  logic                                   snp_valid_r;
  logic                                   snp_valid_nxt;
  logic                                   snp_open_r;
  logic                                   snp_open_nxt;
  dvm_snp_t                               snp_r;
  dvm_snp_t                               snp_nxt;
  ace_t                                   slot_port_r;
  ace_t                                   slot_port_nxt;
  logic                                   slot_cpl_r;
  logic                                   slot_cpl_nxt;
  logic                                   slot_sync_r;
  logic                                   slot_sync_nxt;
  logic                                   slot_drop_r;
  logic                                   slot_drop_nxt;
  logic                                   slot_free;
  logic                                   snp_handshake;
  logic                                   snp_finish;
  logic                                   load_cpl;
  logic                                   load_msg;
  logic      [  NUM_ACE-1:0]              req_seen_r;
  logic      [  NUM_ACE-1:0]              req_sync_r;
  logic      [  NUM_ACE-1:0]              msg_req;
  logic      [  NUM_ACE-1:0]              msg_grant;
  logic      [  NUM_ACE-1:0]              cpl_due;
  logic      [  NUM_ACE-1:0]              cpl_grant;
  ace_t                                   msg_port;
  ace_t                                   cpl_port;
  logic      [  NUM_ACE-1:0]              dvm_done_r;
  logic      [  NUM_ACE-1:0]              dvm_done_nxt;

  // Open Syncs, per originator
  logic      [  NUM_ACE-1:0]              sync_open_r;
  logic      [  NUM_ACE-1:0]              sync_open_nxt;
  logic      [  NUM_ACE-1:0]              sync_snooped_r;
  logic      [  NUM_ACE-1:0]              sync_snooped_nxt;
  logic      [  NUM_ACE-1:0]              sync_drop_r;
  logic      [  NUM_ACE-1:0]              sync_drop_nxt;
  logic      [  NUM_ACE-1:0]              sync_cpl_r;
  logic      [  NUM_ACE-1:0]              sync_cpl_nxt;
  logic      [  NUM_ACE-1:0]              sync_close;
  addr_t     [  NUM_ACE-1:0]              sync_addr_r;
  addr_t     [  NUM_ACE-1:0]              sync_addr_nxt;
  logic      [  NUM_ACE-1:0][ PROT_W-1:0] sync_prot_r;
  logic      [  NUM_ACE-1:0][ PROT_W-1:0] sync_prot_nxt;
  logic      [  NUM_ACE-1:0]              install;

  // Owed DVM Completes, one entry per originator and target
  ace_mask_t [  NUM_ACE-1:0]              owed_r;
  ace_mask_t [  NUM_ACE-1:0]              owed_nxt;
  logic      [  NUM_ACE-1:0][NUM_ACE-1:0] older_r;
  logic      [  NUM_ACE-1:0][NUM_ACE-1:0] older_nxt;
  ace_mask_t [  NUM_ACE-1:0]              owed_by_target;
  ace_mask_t [  NUM_ACE-1:0]              oldest;
  ace_mask_t [  NUM_ACE-1:0]              popped;
  ace_mask_t [  NUM_ACE-1:0]              counting;
  ace_mask_t [  NUM_ACE-1:0]              pausing;
  ace_mask_t [  NUM_ACE-1:0]              expired;
  timeout_t  [  NUM_ACE-1:0][NUM_ACE-1:0] count_r;
  timeout_t  [  NUM_ACE-1:0][NUM_ACE-1:0] count_nxt;
  timeout_t  [  NUM_ACE-1:0][NUM_ACE-1:0] paused_r;
  timeout_t  [  NUM_ACE-1:0][NUM_ACE-1:0] paused_nxt;
  logic                                   timeout_on;
  timeout_t                               count_limit;

  // Fault events
  logic      [  ENTRIES-1:0]              flt_pend_r;
  logic      [  ENTRIES-1:0]              flt_pend_nxt;
  logic      [  ENTRIES-1:0]              flt_grant;
  logic                                   flt_valid_r;
  flt_t                                   flt_r;
  flt_t                                   flt_nxt;

  // Answer each port's ready pair once
  // A port lowers its ready in the cycle after the done pulse, so the ready
  // must be seen low before the next pair fires.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      bar_fire[p] = low_r[p] && i_bar_ready[p];
      low_nxt[p]  = !bar_fire[p] && (low_r[p] || !i_bar_ready[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r      <= '1;
      bar_done_r <= '0;
    end else begin
      low_r      <= low_nxt;
      bar_done_r <= bar_fire;
    end
  end

  assign o_bar_done = bar_done_r;

  // Look at each request one cycle before taking it
  // The request is decoded into flops first, so that the wide take enable does
  // not start at an input port. A DVM message loses one cycle to it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_seen_r <= '0;
    end else begin
      req_seen_r <= i_dvm_valid & ~o_dvm_ready & ~i_quar;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_ACE; p++) begin
      req_sync_r[p] <= dvm_is_sync(i_dvm[p].addr);
    end
  end

  // Find the Syncs whose targets have all completed
  always_comb begin
    for (int o = 0; o < NUM_ACE; o++) begin
      cpl_due[o] = sync_open_r[o] && sync_snooped_r[o] && !sync_drop_r[o] && !sync_cpl_r[o] &&
          !i_quar[o] && owed_r[o] == '0 && flt_pend_r[o*NUM_ACE+:NUM_ACE] == '0;
      sync_close[o] = sync_open_r[o] && sync_snooped_r[o] && sync_drop_r[o] && !sync_cpl_r[o] &&
          owed_r[o] == '0 && flt_pend_r[o*NUM_ACE+:NUM_ACE] == '0;
      msg_req[o] = i_dvm_valid[o] && req_seen_r[o] && !i_quar[o] && !(req_sync_r[o] && sync_open_r[o]);
    end
  end

  // Take Completes ahead of new messages, each group in turn
  zci_rr_pick #(
      .N(NUM_ACE)
  ) u_cpl_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (cpl_due),
      .i_advance(load_cpl),
      .o_grant  (cpl_grant)
  );

  zci_rr_pick #(
      .N(NUM_ACE)
  ) u_msg_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (msg_req),
      .i_advance(load_msg),
      .o_grant  (msg_grant)
  );

  always_comb begin
    msg_port = '0;
    cpl_port = '0;
    for (int o = 0; o < NUM_ACE; o++) begin
      if (msg_grant[o]) msg_port = ace_t'(o);
      if (cpl_grant[o]) cpl_port = ace_t'(o);
    end
  end

  assign slot_free = !snp_valid_r && !snp_open_r;
  assign load_cpl = slot_free && |cpl_due;
  assign load_msg = slot_free && !(|cpl_due) && |msg_req;
  assign o_dvm_ready = load_msg ? msg_grant : '0;

  // Run the snoop slot
  assign snp_handshake = snp_valid_r && i_snp_ready;
  assign snp_finish = snp_open_r && i_snp_done;

  always_comb begin
    snp_valid_nxt = (snp_valid_r && !snp_handshake) || load_cpl || load_msg;
    snp_open_nxt  = (snp_open_r && !snp_finish) || snp_handshake;
    snp_nxt       = snp_r;
    slot_port_nxt = slot_port_r;
    slot_cpl_nxt  = slot_cpl_r;
    slot_sync_nxt = slot_sync_r;
    slot_drop_nxt = slot_drop_r || i_quar[slot_port_r];

    if (load_cpl) begin
      snp_nxt = '{
          addr: '0,
          addr2: '0,
          two_part: 1'b0,
          snoop: SNP_DVM_COMPLETE,
          targets: ONE << cpl_port,
          prot: sync_prot_r[cpl_port]
      };
      slot_port_nxt = cpl_port;
      slot_cpl_nxt = 1'b1;
      slot_sync_nxt = 1'b0;
      slot_drop_nxt = 1'b0;
    end else if (load_msg) begin
      snp_nxt = '{
          addr: i_dvm[msg_port].addr,
          addr2: i_dvm[msg_port].addr2,
          two_part: i_dvm[msg_port].two_part,
          snoop: SNP_DVM_MESSAGE,
          targets: ~i_quar & ~(ONE << msg_port),
          prot: i_dvm[msg_port].prot
      };
      slot_port_nxt = msg_port;
      slot_cpl_nxt = 1'b0;
      slot_sync_nxt = req_sync_r[msg_port];
      slot_drop_nxt = 1'b0;
    end
  end

  // Answer the originator once its message has been snooped
  always_comb begin
    dvm_done_nxt = '0;
    if (snp_finish && !slot_cpl_r && !slot_drop_r && !i_quar[slot_port_r]) begin
      dvm_done_nxt[slot_port_r] = 1'b1;
    end
  end

  // Track each originator's open Sync
  always_comb begin
    sync_open_nxt    = sync_open_r & ~sync_close;
    sync_snooped_nxt = sync_snooped_r;
    sync_drop_nxt    = sync_drop_r | (sync_open_r & i_quar);
    sync_cpl_nxt     = sync_cpl_r;
    sync_addr_nxt    = sync_addr_r;
    sync_prot_nxt    = sync_prot_r;
    install          = '0;

    if (load_msg && slot_sync_nxt) begin
      sync_open_nxt[msg_port] = 1'b1;
      sync_snooped_nxt[msg_port] = 1'b0;
      sync_drop_nxt[msg_port] = 1'b0;
      sync_cpl_nxt[msg_port] = 1'b0;
      sync_addr_nxt[msg_port] = i_dvm[msg_port].addr;
      sync_prot_nxt[msg_port] = i_dvm[msg_port].prot;
    end
    if (load_cpl) begin
      sync_cpl_nxt[cpl_port] = 1'b1;
    end
    if (snp_handshake && slot_sync_r) begin
      install[slot_port_r] = 1'b1;
    end
    if (snp_finish && slot_sync_r) begin
      sync_snooped_nxt[slot_port_r] = 1'b1;
    end
    if (snp_finish && slot_cpl_r) begin
      sync_open_nxt[slot_port_r] = 1'b0;
      sync_cpl_nxt[slot_port_r]  = 1'b0;
    end
  end

  // Pick the oldest owed entry of each target
  always_comb begin
    for (int o = 0; o < NUM_ACE; o++) begin
      for (int t = 0; t < NUM_ACE; t++) begin
        owed_by_target[t][o] = owed_r[o][t];
      end
    end
    for (int o = 0; o < NUM_ACE; o++) begin
      for (int t = 0; t < NUM_ACE; t++) begin
        oldest[o][t] = owed_r[o][t] && !(|(owed_by_target[t] & older_r[o]));
        popped[o][t] = oldest[o][t] && i_dvm_cpl[t];
      end
    end
  end

  // Time the owed entries
  // A timer counts in the cycles in which it does not pause, and it pauses only
  // while its target waits on another port's snoop and it has paused fewer than
  // SNOOP_TIMEOUT cycles. The last counted cycle is the expiry.
  // It also stands still, without a cap, while the target's own port holds an
  // AR at the head of its AR register, because the DVM Complete may be behind it.
  assign timeout_on  = i_dvm_timeout != '0;
  assign count_limit = i_dvm_timeout - timeout_t'(1);

  always_comb begin
    for (int o = 0; o < NUM_ACE; o++) begin
      for (int t = 0; t < NUM_ACE; t++) begin
        logic running;

        running = owed_r[o][t] && sync_snooped_r[o] && timeout_on;
        pausing[o][t] = running && !i_ar_wait[t] && i_port_wait[t] &&
            paused_r[o][t] < i_snoop_timeout;
        counting[o][t] = running && !i_ar_wait[t] && !pausing[o][t];
        expired[o][t] = counting[o][t] && count_r[o][t] >= count_limit && !popped[o][t] &&
            !i_quar[t];

        count_nxt[o][t] = count_r[o][t];
        paused_nxt[o][t] = paused_r[o][t];
        if (install[o]) begin
          count_nxt[o][t]  = '0;
          paused_nxt[o][t] = '0;
        end else begin
          if (counting[o][t] && count_r[o][t] != '1)
            count_nxt[o][t] = count_r[o][t] + timeout_t'(1);
          if (pausing[o][t]) paused_nxt[o][t] = paused_r[o][t] + timeout_t'(1);
        end
      end
    end
  end

  // Update the owed entries and their age order
  always_comb begin
    owed_nxt  = owed_r;
    older_nxt = older_r;
    for (int o = 0; o < NUM_ACE; o++) begin
      if (install[o]) begin
        owed_nxt[o] = snp_r.targets & ~i_quar & ~(ONE << o);
        for (int j = 0; j < NUM_ACE; j++) begin
          older_nxt[o][j] = (j != o);
          older_nxt[j][o] = 1'b0;
        end
      end else begin
        owed_nxt[o] = owed_r[o] & ~popped[o] & ~expired[o] & ~i_quar;
        if (snp_finish && slot_sync_r && slot_port_r == ace_t'(o)) begin
          owed_nxt[o] = owed_nxt[o] & ~i_snp_lost;
        end
      end
    end
  end

  // Queue a DVM_TIMEOUT event per expired entry and send one per cycle
  always_comb begin
    for (int o = 0; o < NUM_ACE; o++) begin
      for (int t = 0; t < NUM_ACE; t++) begin
        flt_pend_nxt[o*NUM_ACE+t] = (flt_pend_r[o*NUM_ACE+t] && !flt_grant[o*NUM_ACE+t]) ||
            expired[o][t];
      end
    end
  end

  zci_rr_pick #(
      .N(ENTRIES)
  ) u_flt_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (flt_pend_r),
      .i_advance(1'b1),
      .o_grant  (flt_grant)
  );

  always_comb begin
    flt_nxt = flt_r;
    for (int o = 0; o < NUM_ACE; o++) begin
      for (int t = 0; t < NUM_ACE; t++) begin
        if (flt_grant[o*NUM_ACE+t]) begin
          flt_nxt = '{
              code: SYN_DVM_TIMEOUT,
              port: port_t'(t),
              id: '0,
              addr: sync_addr_r[o],
              chan: CHAN_AC
          };
        end
      end
    end
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snp_valid_r    <= 1'b0;
      snp_open_r     <= 1'b0;
      slot_port_r    <= '0;
      slot_cpl_r     <= 1'b0;
      slot_sync_r    <= 1'b0;
      slot_drop_r    <= 1'b0;
      dvm_done_r     <= '0;
      sync_open_r    <= '0;
      sync_snooped_r <= '0;
      sync_drop_r    <= '0;
      sync_cpl_r     <= '0;
      owed_r         <= '0;
      older_r        <= '0;
      count_r        <= '0;
      paused_r       <= '0;
      flt_pend_r     <= '0;
      flt_valid_r    <= 1'b0;
    end else begin
      snp_valid_r    <= snp_valid_nxt;
      snp_open_r     <= snp_open_nxt;
      slot_port_r    <= slot_port_nxt;
      slot_cpl_r     <= slot_cpl_nxt;
      slot_sync_r    <= slot_sync_nxt;
      slot_drop_r    <= slot_drop_nxt;
      dvm_done_r     <= dvm_done_nxt;
      sync_open_r    <= sync_open_nxt;
      sync_snooped_r <= sync_snooped_nxt;
      sync_drop_r    <= sync_drop_nxt;
      sync_cpl_r     <= sync_cpl_nxt;
      owed_r         <= owed_nxt;
      older_r        <= older_nxt;
      count_r        <= count_nxt;
      paused_r       <= paused_nxt;
      flt_pend_r     <= flt_pend_nxt;
      flt_valid_r    <= |flt_pend_r;
    end
  end

  // Data registers
  always_ff @(posedge i_clk) begin
    snp_r       <= snp_nxt;
    sync_addr_r <= sync_addr_nxt;
    sync_prot_r <= sync_prot_nxt;
    flt_r       <= flt_nxt;
  end

  assign o_snp_valid = snp_valid_r;
  assign o_snp       = snp_r;
  assign o_dvm_done  = dvm_done_r;
  assign o_flt_valid = flt_valid_r;
  assign o_flt       = flt_r;

`ifndef SYNTHESIS
  a_snp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_snp_valid && !i_snp_ready |=> o_snp_valid && $stable(
      o_snp
  ));
  a_one_snoop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(snp_valid_r && snp_open_r));
  a_done_when_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snp_done |-> snp_open_r);
  a_lost_in_targets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_snp_done |-> (i_snp_lost & ~snp_r.targets) == '0);
  a_one_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_dvm_ready));
  a_one_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_dvm_done));
  a_flt_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flt_valid |-> o_flt.code == SYN_DVM_TIMEOUT);

  // Leave reset with every timer cleared
  // The check waits for a clock edge in reset, because the sampled reset before the first
  // edge is not known.
  logic reset_seen_r;

  initial reset_seen_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  a_timers_reset :
  assert property (@(posedge i_clk) reset_seen_r && $rose(
      i_rst_n
  ) |-> count_r == '0 && paused_r == '0);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_bar_checks
    a_bar_pulse :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bar_done[p] |=> !o_bar_done[p]);
    a_bar_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bar_done[p] |-> $past(
        i_bar_ready[p]
    ));
  end

  ace_mask_t [NUM_ACE-1:0] expired_by_target;

  always_comb begin
    for (int o = 0; o < NUM_ACE; o++) begin
      for (int t = 0; t < NUM_ACE; t++) expired_by_target[t][o] = expired[o][t];
    end
  end

  for (genvar p = 0; p < NUM_ACE; p++) begin : g_port_checks
    a_one_sync :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_dvm_valid[p] && o_dvm_ready[p] && dvm_is_sync(
        i_dvm[p].addr
    ) |-> !sync_open_r[p]);
    a_request_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_dvm_valid[p] && !o_dvm_ready[p] && !i_quar[p] |=>
        (i_dvm_valid[p] && $stable(
        i_dvm[p]
    )) || i_quar[p]);
    a_ready_not_quar :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dvm_ready[p] |-> !i_quar[p]);
    a_not_own_target :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !owed_r[p][p]);
    a_owed_when_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        owed_r[p] != '0 || flt_pend_r[p*NUM_ACE+:NUM_ACE] != '0 |-> sync_open_r[p]);
    a_owed_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
        owed_by_target[p]
    ) <= NUM_ACE - 1);
    a_cpl_after_fwd :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) sync_cpl_r[p] |-> sync_snooped_r[p]);
    a_ar_wait_no_expiry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ar_wait[p] |-> expired_by_target[p] == '0);
  end
`endif

endmodule
