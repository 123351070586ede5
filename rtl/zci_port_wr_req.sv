// Port write request presentation

module zci_port_wr_req
  import zci_pkg::*;
#(
    parameter int PORT = 0,
    parameter bit LITE = 1'b0,
    parameter int ID_BITS = ACE_ID_W,
    parameter int SLOTS = ACE_WR_SLOTS,
    parameter int LINES = ACE_WBUF_LINES,
    localparam int SW = $clog2(SLOTS),
    localparam int PAGE_W = 12,
    localparam int LIDX_W = PAGE_W - LINE_OFS_W,
    localparam int PIECE_W = 7
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic          i_normal_push,
    // An ACE-Lite port has no memory-update queue
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          i_mu_push,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [SW-1:0] i_push_slot,

    input addr_t [SLOTS-1:0]              i_addr,
    input logic  [SLOTS-1:0][ID_BITS-1:0] i_id,
    input txn_e  [SLOTS-1:0]              i_txn,
    input logic  [SLOTS-1:0][  QOS_W-1:0] i_qos,
    input logic  [SLOTS-1:0][ PROT_W-1:0] i_prot,
    input logic  [SLOTS-1:0][ LIDX_W-1:0] i_lidx0,
    input logic  [SLOTS-1:0][PIECE_W-1:0] i_pieces,
    input logic  [SLOTS-1:0]              i_busy,
    input logic  [SLOTS-1:0][  SLOTS-1:0] i_older,
    input logic  [SLOTS-1:0]              i_query_match,
    input logic  [SLOTS-1:0]              i_local,
    input logic  [SLOTS-1:0]              i_mu,
    input logic  [SLOTS-1:0]              i_bar,
    input logic  [SLOTS-1:0]              i_excl,
    input logic  [SLOTS-1:0]              i_nodata,
    input logic  [SLOTS-1:0]              i_multi,
    input logic  [SLOTS-1:0]              i_wfull,
    input logic  [SLOTS-1:0]              i_cancel,
    input logic  [SLOTS-1:0]              i_sent,
    input logic  [SLOTS-1:0]              i_sent_any,
    input logic  [SLOTS-1:0]              i_delivered,
    input logic  [SLOTS-1:0]              i_hold,

    input logic [LINES-1:0]             i_own,
    input logic [LINES-1:0][    SW-1:0] i_owner,
    input logic [LINES-1:0][LIDX_W-1:0] i_lidx,
    input logic [LINES-1:0]             i_start,
    input logic [LINES-1:0]             i_closed,
    input logic [LINES-1:0]             i_line_sent,
    input logic [LINES-1:0]             i_full,

    output logic [SW-1:0] o_normal_head,
    output logic [SW-1:0] o_mu_head,
    output logic          o_normal_skip,
    output logic          o_normal_pop,
    output logic          o_mu_skip,

    output logic              o_req_valid,
    output req_t              o_req,
    input  logic              i_req_ready,
    output logic              o_accepted,
    output logic              o_last_piece,
    output logic              o_sent_valid,
    output logic [WBUF_W-1:0] o_sent_line
);

  localparam int PCNT_W = $clog2(SLOTS + 1);

  logic  [     SW-1:0] nf_head;
  logic                offer_taken;
  logic  [  SLOTS-1:0] slice_vec;
  logic  [ WBUF_W-1:0] offer_line_r;
  logic                nf_pop;
  logic                nf_valid;
  // The queues check their i_own bounds
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [ PCNT_W-1:0] nf_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                mf_valid;
  logic  [     SW-1:0] mf_head;
  // An ACE-Lite port has no memory-update queue
  /* verilator lint_off UNUSEDSIGNAL */
  logic                mf_pop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                normal_go;
  logic                mu_go;
  logic                n_skip;
  logic                m_skip;
  logic                dr1_block;
  logic                accepted;
  logic                offer_mu_r;
  logic                offer_nodata_r;
  logic                req_valid_r;
  req_t                req_r;
  logic  [     SW-1:0] go_slot;
  logic  [ WBUF_W-1:0] go_line;
  logic  [  SLOTS-1:0] line_eq;
  logic  [PIECE_W-1:0] head_sent_r;
  logic  [  LINES-1:0] n_cand;
  logic  [  LINES-1:0] m_cand;
  logic  [ WBUF_W-1:0] n_line;
  logic  [ WBUF_W-1:0] m_line;
  logic                n_final;
  addr_t               go_addr;

  zci_fifo #(
      .WIDTH(SW),
      .DEPTH(SLOTS)
  ) u_normal (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_normal_push),
      .i_data (i_push_slot),
      .i_pop  (nf_pop),
      .o_valid(nf_valid),
      .o_data (nf_head),
      .o_count(nf_count)
  );

  if (!LITE) begin : g_mu
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PCNT_W-1:0] mf_count;
    /* verilator lint_on UNUSEDSIGNAL */
    logic              mf_push;

    // Memory-update writes get a queue of their i_own so they can pass i_older
    // writes that wait for normal trackers. The reserved trackers would
    // otherwise be unreachable behind them.
    assign mf_push = i_mu_push;

    zci_fifo #(
        .WIDTH(SW),
        .DEPTH(SLOTS)
    ) u_mu (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (mf_push),
        .i_data (i_push_slot),
        .i_pop  (mf_pop),
        .o_valid(mf_valid),
        .o_data (mf_head),
        .o_count(mf_count)
    );
  end else begin : g_no_mu
    assign mf_valid = 1'b0;
    assign mf_head  = '0;
  end

  // Find the next i_closed piece of each queue head
  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      n_cand[l] = i_own[l] && i_closed[l] && !i_line_sent[l] && i_owner[l] == nf_head;
      m_cand[l] = i_own[l] && i_closed[l] && !i_line_sent[l] && i_owner[l] == mf_head;
    end
    n_line = '0;
    m_line = '0;
    for (int l = LINES - 1; l >= 0; l--) begin
      if (n_cand[l]) n_line = WBUF_W'(l);
      if (m_cand[l]) m_line = WBUF_W'(l);
    end
  end

  // Compare a memory-update line with every line an i_older write covers
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      line_eq[i] = i_addr[i][ADDR_W-1:PAGE_W] == i_addr[mf_head][ADDR_W-1:PAGE_W] &&
                   PIECE_W'(i_addr[mf_head][PAGE_W-1:LINE_OFS_W] - i_lidx0[i]) < i_pieces[i];
    end
  end

  // A memory-update write never passes an i_older write to its i_own line
  assign m_skip = mf_valid && i_cancel[mf_head];
  assign mu_go = mf_valid && !i_cancel[mf_head] && i_wfull[mf_head] && |m_cand &&
                 !(|(i_older[mf_head] & i_busy & ~i_mu & ~i_local & ~i_bar & ~i_sent & line_eq));

  // Other writes keep their place behind i_older memory-update writes, and a
  // line-holding write waits while an i_older same-ID write is open in the other slice
  always_comb begin
    for (int i = 0; i < SLOTS; i++)
    slice_vec[i] = i_multi[i] || i_addr[i][SLICE_BIT] != i_addr[nf_head][SLICE_BIT];
  end

  assign dr1_block = !LITE && txn_holds_line(
      i_txn[nf_head]
  ) && |(i_older[nf_head] & i_query_match & i_sent_any & ~i_delivered & slice_vec);

  // An ACE write enters only once all its data is in; an ACE-Lite piece as soon as it closes
  assign n_skip = nf_valid && (LITE ? head_sent_r == i_pieces[nf_head] : i_cancel[nf_head]);
  assign normal_go = nf_valid && !n_skip && (LITE || i_wfull[nf_head]) &&
                     (i_nodata[nf_head] ? head_sent_r == '0 : |n_cand) &&
                     !(mf_valid && i_older[nf_head][mf_head]) && !dr1_block &&
                     !(i_hold[nf_head] && i_txn[nf_head] != TXN_EVICT);
  assign n_final = head_sent_r + PIECE_W'(1) == i_pieces[nf_head];

  // Offer the best queue head again every cycle until the arbiter takes it.
  // The offer can change while it waits, so a memory-update write overtakes a
  // normal write that the arbiter holds back for lack of normal trackers.
  assign accepted = req_valid_r && i_req_ready;
  assign offer_taken = accepted && !offer_nodata_r;
  assign nf_pop = (accepted && !offer_mu_r && n_final) || (n_skip && !(req_valid_r && !offer_mu_r));
  assign mf_pop = (accepted && offer_mu_r) || m_skip;
  assign go_slot = mu_go ? mf_head : nf_head;
  assign go_line = mu_go ? m_line : n_line;
  assign go_addr = i_nodata[go_slot] ? i_addr[go_slot] : {
    i_addr[go_slot][ADDR_W-1:PAGE_W],
    i_lidx[go_line],
    i_start[go_line] ? i_addr[go_slot][LINE_OFS_W-1:0] : LINE_OFS_W'(0)
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      offer_mu_r  <= 1'b0;
      head_sent_r <= '0;
    end else begin
      req_valid_r <= !accepted && (mu_go || normal_go);
      if (!accepted) offer_mu_r <= mu_go;
      if (nf_pop) head_sent_r <= '0;
      else if (accepted && !offer_mu_r) head_sent_r <= head_sent_r + PIECE_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!accepted) begin
      req_r.txn       <= i_txn[go_slot];
      req_r.addr      <= go_addr;
      req_r.slot      <= slot_t'(go_slot);
      req_r.id        <= id_t'(i_id[go_slot]);
      req_r.qos       <= i_qos[go_slot];
      req_r.prot      <= i_prot[go_slot];
      req_r.full_line <= !i_nodata[go_slot] && i_full[go_line];
      req_r.wbuf_line <= go_line;
      req_r.excl      <= i_excl[go_slot];
      offer_line_r    <= go_line;
      offer_nodata_r  <= i_nodata[go_slot];
    end
    req_r.port <= port_t'(PORT);
  end

  assign o_req_valid   = req_valid_r;
  assign o_req         = req_r;

  assign o_normal_head = nf_head;
  assign o_mu_head     = mf_head;
  assign o_normal_skip = n_skip;
  assign o_normal_pop  = nf_pop;
  assign o_mu_skip     = m_skip;
  assign o_accepted    = accepted;
  assign o_last_piece  = offer_mu_r || n_final;
  assign o_sent_valid  = offer_taken;
  assign o_sent_line   = offer_line_r;

`ifndef SYNTHESIS
  a_offer_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_req_valid |-> (offer_mu_r ? mf_valid && req_r.slot[SW-1:0] == mf_head
                                               : nf_valid && req_r.slot[SW-1:0] == nf_head));
  a_mu_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accepted && offer_mu_r |-> txn_is_mem_update(
      o_req.txn
  ));
  a_barrier_not_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_req_valid |-> o_req.txn != TXN_WRITE_BARRIER && !i_bar[req_r.slot[SW-1:0]]);
  a_excl_one_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_req_valid && o_req.excl |-> !i_multi[req_r.slot[SW-1:0]]);
  a_held_not_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_req_valid && !offer_mu_r |-> !i_hold[req_r.slot[SW-1:0]] ||
                   i_txn[req_r.slot[SW-1:0]] == TXN_EVICT);
`endif

endmodule
