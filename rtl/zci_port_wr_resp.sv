// Port write responses

module zci_port_wr_resp
  import zci_pkg::*;
#(
    parameter int PORT = 0,
    parameter bit LITE = 1'b0,
    parameter int ID_BITS = ACE_ID_W,
    parameter int SLOTS = ACE_WR_SLOTS,
    localparam int SW = $clog2(SLOTS)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_quar,
    input timeout_t i_ack_timeout,
    input timeout_t i_resp_timeout,

    input  logic          i_pick_valid,
    input  logic [SW-1:0] i_pick_slot,
    output logic          o_pick_take,

    input addr_t [SLOTS-1:0]              i_addr,
    input logic  [SLOTS-1:0][ID_BITS-1:0] i_id,
    input txn_e  [SLOTS-1:0]              i_txn,
    input logic  [SLOTS-1:0][ RESP_W-1:0] i_lresp,
    input logic  [SLOTS-1:0][ RESP_W-1:0] i_cresp,
    input trk_t  [SLOTS-1:0]              i_trk,
    input logic  [SLOTS-1:0]              i_busy,
    input logic  [SLOTS-1:0]              i_local,
    input logic  [SLOTS-1:0]              i_mu,
    input logic  [SLOTS-1:0]              i_bar,
    input logic  [SLOTS-1:0]              i_multi,
    input logic  [SLOTS-1:0]              i_cancel,
    input logic  [SLOTS-1:0]              i_delivered,
    input logic  [SLOTS-1:0]              i_qnew,

    input logic          i_cancel_now,
    input logic          i_head_drain,
    input logic          i_head_mu,
    input logic [SW-1:0] i_head_slot,

    input logic i_awvalid,
    input logic i_aw_mu,
    input line_addr_t i_aw_line,

    output logic               o_bvalid,
    input  logic               i_bready,
    output logic [ID_BITS-1:0] o_bid,
    output logic [ RESP_W-1:0] o_bresp,
    input  logic               i_wack,
    output logic               o_b_pop,
    output logic [     SW-1:0] o_b_slot,

    input logic [NUM_SLICES-1:0] i_cpl_valid,
    input cpl_t [NUM_SLICES-1:0] i_cpl,

    output logic     o_bdone_valid,
    output trk_ref_t o_bdone,
    output logic     o_wack_valid,
    output trk_ref_t o_wack,

    input  line_addr_t i_snp_line,
    input  logic       i_snp_open,
    output logic       o_wpend,

    output logic     o_wcancel_valid,
    output wcancel_t o_wcancel,
    output logic     o_mu_bdone_valid,
    output wcancel_t o_mu_bdone,
    output logic     o_drained,

    output logic          o_free_valid,
    output logic [SW-1:0] o_free_slot,

    // Fault events: WACK timeout, B acceptance timeout, late WACK
    output logic [2:0] o_flt_valid,
    output flt_t [2:0] o_flt,
    input  logic       i_late_room,
    input  logic       i_fire_room
);

  localparam int BDEPTH = 2;
  localparam int BCNT_W = $clog2(BDEPTH + 1);
  localparam int BENTRY_W = ID_BITS + RESP_W + SW;
  localparam int DONE_BITS = NUM_SLICES * NUM_TRK;

  logic          quar_r;
  logic          b_pop;
  logic [SW-1:0] b_slot;
  logic          pick_take;
  logic          free_valid_in;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) quar_r <= 1'b0;
    else quar_r <= i_quar;
  end

  // B queue
  logic [BENTRY_W-1:0] bq_in;
  logic [BENTRY_W-1:0] bq_head;
  logic                bq_valid;
  logic [  BCNT_W-1:0] bq_count;
  logic                b_drop;
  logic                bdrop_r;
  logic [  RESP_W-1:0] b_resp;
  logic                b_snp_hold;

  // Hold the B of a memory-update write while a snoop of its line waits for its CR
  assign pick_take = i_pick_valid && !b_snp_hold && bq_count < BCNT_W'(BDEPTH);

  // A cancelled write answers SLVERR unless a piece already did worse
  assign b_resp = i_local[i_pick_slot] ? i_lresp[i_pick_slot] :
                  i_cancel[i_pick_slot] && i_cresp[i_pick_slot] < RESP_SLVERR ? RESP_SLVERR :
                  i_cresp[i_pick_slot];
  assign bq_in = {i_id[i_pick_slot], b_resp, i_pick_slot};

  zci_fifo #(
      .WIDTH(BENTRY_W),
      .DEPTH(BDEPTH)
  ) u_bq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (pick_take),
      .i_data (bq_in),
      .i_pop  (b_pop),
      .o_valid(bq_valid),
      .o_data (bq_head),
      .o_count(bq_count)
  );

  // Drop open responses of a quarantined port, and every B after an accept timeout
  logic                boffered_r;
  logic                bhold_valid_r;
  logic  [ID_BITS-1:0] bhold_id_r;
  logic  [ RESP_W-1:0] bhold_resp_r;
  addr_t               bhold_addr_r;
  logic                bhold_load;
  logic                bhold_take;
  logic                bshow_head;
  logic                b_untimed;
  logic  [ID_BITS-1:0] bq_id;
  logic  [ RESP_W-1:0] bq_resp;

  assign {bq_id, bq_resp, b_slot} = bq_head;
  assign b_drop = bdrop_r || (quar_r && !i_qnew[b_slot]);

  // Keep a B already offered when its drop starts. It moves to the hold
  // register and leaves the queue as dropped, so its write retires while the
  // B waits for its handshake.
  assign bshow_head = !bhold_valid_r && bq_valid && (!b_drop || boffered_r);
  assign bhold_load = !bhold_valid_r && bq_valid && b_drop && boffered_r && !i_bready;
  assign bhold_take = bhold_valid_r && i_bready;
  assign b_pop = bq_valid && (b_drop || (!bhold_valid_r && i_bready));
  assign b_untimed = bhold_valid_r ? quar_r || bdrop_r || !bq_valid :
      bq_valid && b_drop && boffered_r;

  assign o_bvalid = bhold_valid_r || bshow_head;
  assign o_bid = bhold_valid_r ? bhold_id_r : bq_id;
  assign o_bresp = bhold_valid_r ? bhold_resp_r : bq_resp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      boffered_r    <= 1'b0;
      bhold_valid_r <= 1'b0;
    end else begin
      boffered_r <= o_bvalid && !i_bready;
      if (bhold_load) bhold_valid_r <= 1'b1;
      else if (bhold_take) bhold_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (bhold_load) begin
      bhold_id_r   <= bq_id;
      bhold_resp_r <= bq_resp;
      bhold_addr_r <= i_addr[b_slot];
    end
  end

  // Tell the tracker that the B went out. Memory-update writes and Evict get
  // no pulse, because their tracker retired at memory B and may be reused.
  logic     bdone_valid_r;
  trk_ref_t bdone_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bdone_valid_r <= 1'b0;
    else
      bdone_valid_r <= b_pop && !i_local[b_slot] && !i_multi[b_slot] && !i_cancel[b_slot] &&
                       !i_bar[b_slot] && !txn_retires_at_b(
          i_txn[b_slot]
      );
  end

  always_ff @(posedge i_clk) begin
    if (b_pop) begin
      bdone_r.slice <= i_addr[b_slot][SLICE_BIT];
      bdone_r.trk   <= i_trk[b_slot];
    end
  end

  // Pieces of a split write retire as they complete; the B follows the last.
  // The pick of the next pending piece is registered, so that the 128-wide
  // priority search stays off the path to o_bdone.
  logic     [DONE_BITS-1:0] pdone_r;
  logic     [DONE_BITS-1:0] pdone_nxt;
  logic     [DONE_BITS-1:0] pdone_set;
  logic     [DONE_BITS-1:0] pdone_clr;
  logic                     pdone_any_r;
  trk_ref_t                 pdone_pick_r;
  trk_ref_t                 pdone_pick_nxt;

  always_comb begin
    pdone_set = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (i_cpl_valid[s] && i_cpl[s].is_write && i_multi[i_cpl[s].slot[SW-1:0]]) begin
        pdone_set[s*NUM_TRK+int'(i_cpl[s].trk)] = 1'b1;
      end
    end
    pdone_clr = '0;
    if (!bdone_valid_r && pdone_any_r) pdone_clr[$bits(trk_ref_t)'(pdone_pick_r)] = 1'b1;
    pdone_nxt = (pdone_r & ~pdone_clr) | pdone_set;
    pdone_pick_nxt = '0;
    for (int i = DONE_BITS - 1; i >= 0; i--) begin
      if (pdone_nxt[i]) pdone_pick_nxt = trk_ref_t'(i);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pdone_r      <= '0;
      pdone_any_r  <= 1'b0;
      pdone_pick_r <= '0;
    end else begin
      pdone_r      <= pdone_nxt;
      pdone_any_r  <= |pdone_nxt;
      pdone_pick_r <= pdone_pick_nxt;
    end
  end

  assign o_bdone_valid = bdone_valid_r || pdone_any_r;
  assign o_bdone = bdone_valid_r ? bdone_r : pdone_pick_r;

  // B acceptance timeout; B responses are then dropped until release
  // A held B is timed only after the release and while a B waits behind it.
  logic bacc_fire;

  zci_port_wait u_bacc (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wait   (o_bvalid && !i_bready && !b_untimed),
      .i_timeout(i_resp_timeout),
      .o_fire   (bacc_fire)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bdrop_r <= 1'b0;
    else if (bacc_fire) bdrop_r <= 1'b1;
    else if (quar_r && !i_quar) bdrop_r <= 1'b0;
  end

  // Snooped line against pending memory-update writes. A write counts from the
  // cycle its AWVALID is seen, because the master already answers snoops to
  // that line as write-pending while the AW waits.
  logic [SLOTS-1:0] pending_hit;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      pending_hit[i] = i_busy[i] && i_mu[i] && !i_delivered[i] && !i_cancel[i] &&
                       i_addr[i][ADDR_W-1:LINE_OFS_W] == i_snp_line;
    end
  end

  assign b_snp_hold = i_snp_open && pending_hit[i_pick_slot];

  assign o_wpend = |pending_hit || (i_awvalid && i_aw_mu && i_aw_line == i_snp_line);

  // Tell the trackers about a cancelled memory-update write
  logic     wcancel_valid_r;
  wcancel_t wcancel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wcancel_valid_r <= 1'b0;
    else wcancel_valid_r <= i_cancel_now && !i_head_drain && i_head_mu;
  end

  always_ff @(posedge i_clk) begin
    if (i_cancel_now) begin
      wcancel_r.port <= port_t'(PORT);
      wcancel_r.line <= i_addr[i_head_slot][ADDR_W-1:LINE_OFS_W];
    end
  end

  assign o_wcancel_valid = wcancel_valid_r;
  assign o_wcancel = wcancel_r;

  // Tell the trackers that a memory-update write has left the write-pending
  // window. Its tracker retired at memory B, so a later snoop that still sees
  // a write-pending CR needs this to know the data is already in memory.
  logic     mu_bdone_valid_r;
  wcancel_t mu_bdone_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mu_bdone_valid_r <= 1'b0;
    else mu_bdone_valid_r <= b_pop && i_mu[b_slot] && !i_cancel[b_slot];
  end

  always_ff @(posedge i_clk) begin
    if (b_pop) begin
      mu_bdone_r.port <= port_t'(PORT);
      mu_bdone_r.line <= i_addr[b_slot][ADDR_W-1:LINE_OFS_W];
    end
  end

  assign o_mu_bdone_valid = mu_bdone_valid_r;
  assign o_mu_bdone = mu_bdone_r;

  // WACK order and slot release
  // A held B that the master takes after the release belongs to a write
  // retired in the drop, so its WACK counts as late.
  logic              ack_fire;
  logic              ack_late;
  logic     [SW-1:0] ack_slot;
  logic              wack_valid_r;
  trk_ref_t          wack_r;

  zci_port_ack #(
      .SLOTS (SLOTS),
      .ACKS  (!LITE),
      .RETIRE(1'b1)
  ) u_ack (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_done     (b_pop),
      .i_done_slot(b_slot),
      .i_ack      (i_wack),
      .i_timeout  (i_ack_timeout),
      .i_flush    (quar_r || bdrop_r),
      .i_owe      (bhold_take && !quar_r && !bdrop_r),
      .i_late_room(i_late_room),
      .i_fire_room(i_fire_room),
      .o_free     (free_valid_in),
      .o_free_slot(ack_slot),
      .o_fire     (ack_fire),
      .o_late     (ack_late)
  );

  assign o_free_slot = ack_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wack_valid_r <= 1'b0;
    end else begin
      wack_valid_r <= !LITE && free_valid_in && !i_local[ack_slot] && !i_cancel[ack_slot] &&
          txn_holds_line(i_txn[ack_slot]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (free_valid_in) begin
      wack_r.slice <= i_addr[ack_slot][SLICE_BIT];
      wack_r.trk   <= i_trk[ack_slot];
    end
  end

  assign o_wack_valid = wack_valid_r;
  assign o_wack = wack_r;

  // Report the write side idle
  logic drained_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) drained_r <= 1'b0;
    else
      drained_r <= !(|i_busy) && !pdone_any_r && !bdone_valid_r && !wack_valid_r &&
                   !wcancel_valid_r && !mu_bdone_valid_r;
  end

  assign o_drained    = drained_r;

  assign o_pick_take  = pick_take;
  assign o_b_pop      = b_pop;
  assign o_b_slot     = b_slot;
  assign o_free_valid = free_valid_in;

  // Name the write of a timeout. A late WACK belongs to a retired write, so
  // its event names no ID or address.
  always_comb begin
    o_flt_valid   = {ack_late, bacc_fire, ack_fire};
    o_flt[0].code = SYN_WACK_TIMEOUT;
    o_flt[0].port = port_t'(PORT);
    o_flt[0].id   = id_t'(i_id[ack_slot]);
    o_flt[0].addr = i_addr[ack_slot];
    o_flt[0].chan = CHAN_B;
    o_flt[1].code = SYN_B_ACCEPT_TIMEOUT;
    o_flt[1].port = port_t'(PORT);
    o_flt[1].id   = id_t'(o_bid);
    o_flt[1].addr = bhold_valid_r ? bhold_addr_r : i_addr[b_slot];
    o_flt[1].chan = CHAN_B;
    o_flt[2].code = SYN_LATE_ACK;
    o_flt[2].port = port_t'(PORT);
    o_flt[2].id   = '0;
    o_flt[2].addr = '0;
    o_flt[2].chan = CHAN_B;
  end

`ifndef SYNTHESIS
  trk_ref_t pdone_first;

  always_comb begin
    pdone_first = '0;
    for (int i = DONE_BITS - 1; i >= 0; i--) begin
      if (pdone_r[i]) pdone_first = trk_ref_t'(i);
    end
  end

  a_pdone_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pdone_any_r == (pdone_r != '0) && (!pdone_any_r || pdone_pick_r == pdone_first));
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_bvalid && !i_bready |=> o_bvalid && $stable(
      o_bid
  ) && $stable(
      o_bresp
  ));
  a_bhold_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bhold_load |-> b_pop && b_drop);
  a_bhold_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bhold_valid_r |-> !bhold_load);
  a_no_pulse_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_pop && txn_retires_at_b(
      i_txn[b_slot]
  ) |=> !bdone_valid_r);
`endif

endmodule
