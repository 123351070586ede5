// Port write channel

module zci_port_wr
  import zci_pkg::*;
#(
    parameter int PORT = 0,
    parameter bit LITE = 1'b0,
    parameter int ID_BITS = ACE_ID_W,
    parameter int SLOTS = ACE_WR_SLOTS,
    parameter int LINES = ACE_WBUF_LINES,
    parameter int RESERVE = 1,
    localparam int SW = $clog2(SLOTS)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_init_done,
    input logic     i_enable,
    input logic     i_quar,
    input timeout_t i_ack_timeout,
    input timeout_t i_resp_timeout,
    input timeout_t i_wdata_timeout,
    input logic     i_flt_room,
    input logic     i_wdata_flt_room,

    input  logic                  i_awvalid,
    output logic                  o_awready,
    input  logic  [  ID_BITS-1:0] i_awid,
    input  addr_t                 i_awaddr,
    input  logic  [    LEN_W-1:0] i_awlen,
    input  logic  [   SIZE_W-1:0] i_awsize,
    input  logic  [  BURST_W-1:0] i_awburst,
    input  logic                  i_awlock,
    input  logic  [   PROT_W-1:0] i_awprot,
    input  logic  [    QOS_W-1:0] i_awqos,
    input  logic  [AWSNOOP_W-1:0] i_awsnoop,
    input  logic  [ DOMAIN_W-1:0] i_awdomain,
    input  logic  [    BAR_W-1:0] i_awbar,

    input  logic  i_wvalid,
    output logic  o_wready,
    input  data_t i_wdata,
    input  strb_t i_wstrb,

    output logic               o_bvalid,
    input  logic               i_bready,
    output logic [ID_BITS-1:0] o_bid,
    output logic [ RESP_W-1:0] o_bresp,
    input  logic               i_wack,

    output logic o_req_valid,
    output req_t o_req,
    input  logic i_req_ready,

    input  logic               i_wbuf_rd_valid,
    input  logic  [WBUF_W-1:0] i_wbuf_rd_line,
    input  beat_t              i_wbuf_rd_beat,
    output data_t              o_wbuf_rd_data,
    output strb_t              o_wbuf_rd_strb,
    input  logic               i_wbuf_free_valid,
    input  logic  [WBUF_W-1:0] i_wbuf_free_line,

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

    output logic o_bar_ready,
    // An ACE-Lite port takes no barriers
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic i_bar_done = 1'b0,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [3:0] o_flt_valid,
    output flt_t [3:0] o_flt
);

  localparam int PCNT_W = $clog2(SLOTS + 1);
  localparam int BDEPTH = 2;
  localparam int BCNT_W = $clog2(BDEPTH + 1);
  localparam int BENTRY_W = ID_BITS + RESP_W + SW;
  localparam int PAGE_W = 12;
  localparam int LIDX_W = PAGE_W - LINE_OFS_W;
  localparam int PIECE_W = 7;
  localparam int PROM_W = 3;
  localparam int DONE_BITS = NUM_SLICES * NUM_TRK;

  // Request checker on the offered AW
  txn_e               chk_txn;
  logic               chk_local;
  logic [ RESP_W-1:0] chk_resp;
  syn_e               chk_syn;
  logic               chk_no_wdata;
  logic [PIECE_W-1:0] chk_pieces;
  // Writes answer with one B whatever the type
  /* verilator lint_off UNUSEDSIGNAL */
  logic               chk_one_beat;
  /* verilator lint_on UNUSEDSIGNAL */

  zci_port_check #(
      .LITE (LITE),
      .WRITE(1'b1)
  ) u_check (
      .i_enable  (i_enable),
      .i_snoop   ({1'b0, i_awsnoop}),
      .i_domain  (i_awdomain),
      .i_bar     (i_awbar),
      .i_lock    (i_awlock),
      .i_offset  (i_awaddr[LINE_OFS_W-1:0]),
      .i_line    (i_awaddr[PAGE_W-1:LINE_OFS_W]),
      .i_len     (i_awlen),
      .i_size    (i_awsize),
      .i_burst   (i_awburst),
      .o_txn     (chk_txn),
      .o_local   (chk_local),
      .o_resp    (chk_resp),
      .o_syn     (chk_syn),
      .o_one_beat(chk_one_beat),
      .o_no_wdata(chk_no_wdata),
      .o_pieces  (chk_pieces)
  );

  // Classify the offered AW; a quarantined port answers everything with SLVERR
  logic              in_local;
  logic [RESP_W-1:0] in_resp;
  logic              in_event;
  logic              in_mu;
  logic              in_bar;
  logic              in_revisit;
  logic [PROM_W-1:0] in_lines;
  logic [LIDX_W-1:0] in_lidx0;
  logic              aw_hs;
  logic              awready_r;
  logic              awready_nxt;
  logic              quar_r;

  assign in_local = chk_local || i_quar;
  assign in_resp = i_quar ? RESP_SLVERR : chk_resp;
  assign in_event = chk_local && !i_quar;
  assign in_mu = !LITE && txn_is_mem_update(chk_txn) && !in_local;
  assign in_bar = !LITE && chk_txn == TXN_WRITE_BARRIER && !in_local;
  assign in_revisit = i_awburst == BURST_WRAP && chk_pieces > PIECE_W'(1) &&
                      i_awaddr[LINE_OFS_W-1:0] != '0;
  assign in_lines = in_local || chk_no_wdata ? '0 :
                    LITE ? (in_revisit ? PROM_W'(2) : PROM_W'(1)) : PROM_W'(chk_pieces);
  assign in_lidx0 = i_awburst == BURST_WRAP ?
      i_awaddr[PAGE_W-1:LINE_OFS_W] & ~(LIDX_W'(chk_pieces) - LIDX_W'(1)) :
      i_awaddr[PAGE_W-1:LINE_OFS_W];
  assign aw_hs = i_awvalid && awready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awready_r <= 1'b0;
      quar_r    <= 1'b0;
    end else begin
      awready_r <= awready_nxt;
      quar_r    <= i_quar;
    end
  end

  assign o_awready = awready_r;

  // Slot contents
  addr_t                          addr_r           [SLOTS];
  logic  [ID_BITS-1:0]            id_r             [SLOTS];
  txn_e                           txn_r            [SLOTS];
  logic  [  QOS_W-1:0]            qos_r            [SLOTS];
  logic  [ PROT_W-1:0]            prot_r           [SLOTS];
  logic  [ RESP_W-1:0]            lresp_r          [SLOTS];
  logic  [ RESP_W-1:0]            cresp_r          [SLOTS];
  trk_t                           trk_r            [SLOTS];
  logic  [PIECE_W-1:0]            pieces_r         [SLOTS];
  logic  [PIECE_W-1:0]            left_r           [SLOTS];
  logic  [ LIDX_W-1:0]            lidx0_r          [SLOTS];
  logic  [  SLOTS-1:0]            local_r;
  logic  [  SLOTS-1:0]            mu_r;
  logic  [  SLOTS-1:0]            bar_r;
  logic  [  SLOTS-1:0]            bar_wait;
  logic  [  SLOTS-1:0]            bar_hold;
  logic                           bar_pend_nxt;
  logic                           bar_block;
  logic  [  SLOTS-1:0]            excl_r;
  logic  [  SLOTS-1:0]            nodata_r;
  logic  [  SLOTS-1:0]            multi_r;
  logic  [  SLOTS-1:0]            qnew_r;
  logic  [  SLOTS-1:0]            wfull_r;
  logic  [  SLOTS-1:0]            queued_r;
  logic  [  SLOTS-1:0]            cancel_r;
  logic  [  SLOTS-1:0]            sent_r;
  logic  [  SLOTS-1:0]            sent_any_r;
  logic  [  SLOTS-1:0]            delivered_r;
  logic  [  SLOTS-1:0]            slice_vec;
  logic  [  SLOTS-1:0]            done_set;
  logic                           offer_taken;
  logic  [ WBUF_W-1:0]            offer_line_r;
  logic                           b_pop;
  logic  [     SW-1:0]            b_slot;

  // Slot table
  // Checked by assertions only, because AWREADY already promised the slot
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           free_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [     SW-1:0]            free_slot;
  logic                           free_next;
  // Writes check same-ID order at the queue head instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [  SLOTS-1:0]            alloc_match;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [  SLOTS-1:0]            query_match;
  logic                           pick_valid;
  logic  [     SW-1:0]            pick_slot;
  logic                           pick_take;
  // B responses start from the done bit, one cycle after completion
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           fast_unused;
  logic  [     SW-1:0]            fast_slot_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           free_valid_in;
  logic  [     SW-1:0]            free_slot_in;
  logic  [  SLOTS-1:0]            busy;
  logic  [  SLOTS-1:0][SLOTS-1:0] older;
  logic  [     SW-1:0]            nf_head;
  logic                           alloc;

  assign alloc = aw_hs;

  zci_slot_table #(
      .SLOTS  (SLOTS),
      .ID_BITS(ID_BITS),
      .AGE    (!LITE)
  ) u_slots (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc       (alloc),
      .i_alloc_id    (i_awid),
      .i_alloc_done  (in_local && chk_no_wdata),
      .o_free_valid  (free_valid),
      .o_free_slot   (free_slot),
      .o_free_next   (free_next),
      .o_alloc_match (alloc_match),
      .i_query_id    (id_r[nf_head]),
      .o_query_match (query_match),
      .i_done_set    (done_set),
      .o_pick_valid  (pick_valid),
      .o_pick_slot   (pick_slot),
      .i_pick_take   (pick_take),
      .o_fast_valid  (fast_unused),
      .o_fast_slot   (fast_slot_unused),
      .i_fast_take   (1'b0),
      .i_release     (pick_take),
      .i_release_slot(pick_slot),
      .i_free        (free_valid_in),
      .i_free_slot   (free_slot_in),
      .o_busy        (busy),
      .o_older       (older)
  );

  // W data, buffer lines and their accounting
  logic                           steer_pop;
  logic                           cancel;
  logic                           wto_fire;
  logic [     SW-1:0]             head_slot;
  logic                           head_drain;
  logic                           head_mu;
  logic [PIECE_W-1:0]             closed_cnt;
  logic                           room_worst;
  logic                           room_offered;
  logic [  LINES-1:0]             own;
  logic [  LINES-1:0][    SW-1:0] owner;
  logic [  LINES-1:0][LIDX_W-1:0] line_lidx;
  logic [  LINES-1:0]             line_start;
  logic [  LINES-1:0]             closed;
  logic [  LINES-1:0]             lsent;
  logic [  LINES-1:0]             line_full;

  zci_port_wdata #(
      .LITE   (LITE),
      .SLOTS  (SLOTS),
      .LINES  (LINES),
      .RESERVE(RESERVE)
  ) u_wdata (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (i_init_done),
      .i_quar         (i_quar),
      .i_wdata_timeout(i_wdata_timeout),
      .i_flt_room     (i_wdata_flt_room),
      .i_alloc        (alloc),
      .i_push         (alloc && !chk_no_wdata),
      .i_slot         (free_slot),
      .i_drain        (in_local),
      .i_mu           (in_mu),
      .i_off          (i_awaddr[PAGE_W-1:0]),
      .i_size         (i_awsize),
      .i_burst        (i_awburst),
      .i_len          (i_awlen),
      .i_lines        (in_lines),
      .i_revisit      (in_revisit),
      .o_room_worst   (room_worst),
      .o_room_offered (room_offered),
      .i_wvalid       (i_wvalid),
      .o_wready       (o_wready),
      .i_wdata        (i_wdata),
      .i_wstrb        (i_wstrb),
      .i_rd_valid     (i_wbuf_rd_valid),
      .i_rd_line      (i_wbuf_rd_line),
      .i_rd_beat      (i_wbuf_rd_beat),
      .o_rd_data      (o_wbuf_rd_data),
      .o_rd_strb      (o_wbuf_rd_strb),
      .i_free_valid   (i_wbuf_free_valid),
      .i_free_line    (i_wbuf_free_line),
      .i_sent_valid   (offer_taken),
      .i_sent_line    (offer_line_r),
      .o_own          (own),
      .o_owner        (owner),
      .o_lidx         (line_lidx),
      .o_start        (line_start),
      .o_closed       (closed),
      .o_sent         (lsent),
      .o_full         (line_full),
      .o_pop          (steer_pop),
      .o_cancel       (cancel),
      .o_wto          (wto_fire),
      .o_head_slot    (head_slot),
      .o_head_drain   (head_drain),
      .o_head_mu      (head_mu),
      .o_closed_cnt   (closed_cnt)
  );

  // Take an AW only when its slot and buffer room are certain. After a
  // handshake the next AW is unknown, so room for the largest one is needed;
  // otherwise the AW being offered is held by AXI and its own room decides.
  assign awready_nxt = i_init_done && free_next && i_flt_room && !bar_block &&
                       (room_worst || (i_awvalid && !aw_hs && room_offered));
  // Request presentation
  logic                nf_push;
  logic                nf_pop;
  logic                nf_valid;
  // The queues check their own bounds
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

  assign nf_push = alloc && !in_local && !in_mu && !in_bar;

  zci_fifo #(
      .WIDTH(SW),
      .DEPTH(SLOTS)
  ) u_normal (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (nf_push),
      .i_data (free_slot),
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

    // Memory-update writes get a queue of their own so they can pass older
    // writes that wait for normal trackers. The reserved trackers would
    // otherwise be unreachable behind them.
    assign mf_push = alloc && in_mu;

    zci_fifo #(
        .WIDTH(SW),
        .DEPTH(SLOTS)
    ) u_mu (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (mf_push),
        .i_data (free_slot),
        .i_pop  (mf_pop),
        .o_valid(mf_valid),
        .o_data (mf_head),
        .o_count(mf_count)
    );
  end else begin : g_no_mu
    assign mf_valid = 1'b0;
    assign mf_head  = '0;
  end

  // Find the next closed piece of each queue head
  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      n_cand[l] = own[l] && closed[l] && !lsent[l] && owner[l] == nf_head;
      m_cand[l] = own[l] && closed[l] && !lsent[l] && owner[l] == mf_head;
    end
    n_line = '0;
    m_line = '0;
    for (int l = LINES - 1; l >= 0; l--) begin
      if (n_cand[l]) n_line = WBUF_W'(l);
      if (m_cand[l]) m_line = WBUF_W'(l);
    end
  end

  // Compare a memory-update line with every line an older write covers
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      line_eq[i] = addr_r[i][ADDR_W-1:PAGE_W] == addr_r[mf_head][ADDR_W-1:PAGE_W] &&
                   PIECE_W'(addr_r[mf_head][PAGE_W-1:LINE_OFS_W] - lidx0_r[i]) < pieces_r[i];
    end
  end

  // A memory-update write never passes an older write to its own line
  assign m_skip = mf_valid && cancel_r[mf_head];
  assign mu_go = mf_valid && !cancel_r[mf_head] && wfull_r[mf_head] && |m_cand &&
                 !(|(older[mf_head] & busy & ~mu_r & ~local_r & ~bar_r & ~sent_r & line_eq));

  // Other writes keep their place behind older memory-update writes, and a
  // line-holding write waits while an older same-ID write is open in the other slice
  always_comb begin
    for (int i = 0; i < SLOTS; i++)
    slice_vec[i] = multi_r[i] || addr_r[i][SLICE_BIT] != addr_r[nf_head][SLICE_BIT];
  end

  assign dr1_block = !LITE && txn_holds_line(
      txn_r[nf_head]
  ) && |(older[nf_head] & query_match & sent_any_r & ~delivered_r & slice_vec);

  // An ACE write enters only once all its data is in; an ACE-Lite piece as soon as it closes
  assign n_skip = nf_valid && (LITE ? head_sent_r == pieces_r[nf_head] : cancel_r[nf_head]);
  assign normal_go = nf_valid && !n_skip && (LITE || wfull_r[nf_head]) &&
                     (nodata_r[nf_head] ? head_sent_r == '0 : |n_cand) &&
                     !(mf_valid && older[nf_head][mf_head]) && !dr1_block &&
                     !(bar_hold[nf_head] && txn_r[nf_head] != TXN_EVICT);
  assign n_final = head_sent_r + PIECE_W'(1) == pieces_r[nf_head];

  // Offer the best queue head again every cycle until the arbiter takes it.
  // The offer can change while it waits, so a memory-update write overtakes a
  // normal write that the arbiter holds back for lack of normal trackers.
  assign accepted = req_valid_r && i_req_ready;
  assign offer_taken = accepted && !offer_nodata_r;
  assign nf_pop = (accepted && !offer_mu_r && n_final) || (n_skip && !(req_valid_r && !offer_mu_r));
  assign mf_pop = (accepted && offer_mu_r) || m_skip;
  assign go_slot = mu_go ? mf_head : nf_head;
  assign go_line = mu_go ? m_line : n_line;
  assign go_addr = nodata_r[go_slot] ? addr_r[go_slot] : {
    addr_r[go_slot][ADDR_W-1:PAGE_W],
    line_lidx[go_line],
    line_start[go_line] ? addr_r[go_slot][LINE_OFS_W-1:0] : LINE_OFS_W'(0)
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
      req_r.txn       <= txn_r[go_slot];
      req_r.addr      <= go_addr;
      req_r.slot      <= slot_t'(go_slot);
      req_r.id        <= id_t'(id_r[go_slot]);
      req_r.qos       <= qos_r[go_slot];
      req_r.prot      <= prot_r[go_slot];
      req_r.full_line <= !nodata_r[go_slot] && line_full[go_line];
      req_r.wbuf_line <= go_line;
      req_r.excl      <= excl_r[go_slot];
      offer_line_r    <= go_line;
      offer_nodata_r  <= nodata_r[go_slot];
    end
    req_r.port <= port_t'(PORT);
  end

  assign o_req_valid = req_valid_r;
  assign o_req = req_r;

  // Slot state
  logic [ SLOTS-1:0][1:0] cpl_hits;
  logic [RESP_W-1:0]      cpl_worst[SLOTS];

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      cpl_hits[i]  = '0;
      cpl_worst[i] = cresp_r[i];
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (i_cpl_valid[s] && i_cpl[s].is_write) begin
        cpl_hits[i_cpl[s].slot[SW-1:0]][s] = 1'b1;
        if (i_cpl[s].resp[RESP_W-1:0] > cpl_worst[i_cpl[s].slot[SW-1:0]]) begin
          cpl_worst[i_cpl[s].slot[SW-1:0]] = i_cpl[s].resp[RESP_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      addr_r[free_slot]   <= i_awaddr;
      id_r[free_slot]     <= i_awid;
      txn_r[free_slot]    <= chk_txn;
      qos_r[free_slot]    <= i_awqos;
      prot_r[free_slot]   <= i_awprot;
      lresp_r[free_slot]  <= in_resp;
      lidx0_r[free_slot]  <= in_lidx0;
      local_r[free_slot]  <= in_local;
      mu_r[free_slot]     <= in_mu;
      bar_r[free_slot]    <= in_bar;
      excl_r[free_slot]   <= i_awlock;
      nodata_r[free_slot] <= chk_no_wdata;
      multi_r[free_slot]  <= !in_local && chk_pieces > PIECE_W'(1);
    end
    for (int i = 0; i < SLOTS; i++) begin
      if (alloc && free_slot == SW'(i)) begin
        cresp_r[i]  <= RESP_OKAY;
        left_r[i]   <= in_local || in_bar ? '0 : chk_pieces;
        pieces_r[i] <= chk_pieces;
      end else begin
        cresp_r[i] <= cpl_worst[i];
        left_r[i]  <= left_r[i] - PIECE_W'(cpl_hits[i][0]) - PIECE_W'(cpl_hits[i][1]);
        if (cancel && LITE && !head_drain && head_slot == SW'(i)) begin
          left_r[i]   <= left_r[i] - PIECE_W'(cpl_hits[i][0]) - PIECE_W'(cpl_hits[i][1]) -
                         (pieces_r[i] - closed_cnt);
          pieces_r[i] <= closed_cnt;
        end
        if (cancel && !LITE && !head_drain && head_slot == SW'(i)) left_r[i] <= '0;
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (i_cpl_valid[s] && i_cpl[s].is_write) trk_r[i_cpl[s].slot[SW-1:0]] <= i_cpl[s].trk;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wfull_r     <= '0;
      queued_r    <= '0;
      cancel_r    <= '0;
      sent_r      <= '0;
      sent_any_r  <= '0;
      delivered_r <= '0;
      qnew_r      <= '0;
    end else begin
      if (steer_pop) wfull_r[head_slot] <= 1'b1;
      if (cancel && !head_drain) cancel_r[head_slot] <= 1'b1;
      if (accepted) sent_any_r[req_r.slot[SW-1:0]] <= 1'b1;
      if (accepted && (offer_mu_r || n_final)) begin
        sent_r[req_r.slot[SW-1:0]]   <= 1'b1;
        queued_r[req_r.slot[SW-1:0]] <= 1'b0;
      end
      if (n_skip && nf_pop) queued_r[nf_head] <= 1'b0;
      if (m_skip) queued_r[mf_head] <= 1'b0;
      if (b_pop) delivered_r[b_slot] <= 1'b1;
      if (alloc) begin
        wfull_r[free_slot]     <= chk_no_wdata;
        queued_r[free_slot]    <= !in_local && !in_bar;
        cancel_r[free_slot]    <= 1'b0;
        sent_r[free_slot]      <= 1'b0;
        sent_any_r[free_slot]  <= 1'b0;
        delivered_r[free_slot] <= 1'b0;
        qnew_r[free_slot]      <= i_quar;
      end
    end
  end

  // A write is done when its data is in, its pieces are sent and all have completed
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      done_set[i] = busy[i] && wfull_r[i] && !queued_r[i] && left_r[i] == '0 && !bar_wait[i];
    end
  end

  // Barrier AW half
  if (!LITE) begin : g_bar
    logic [SLOTS-1:0] bar_complete;

    // A write counts as complete once its fabric completions are in, or when
    // the port answered it. A cancelled write never needs the fabric.
    assign bar_complete = done_set | local_r | cancel_r;

    zci_port_wr_bar #(
        .SLOTS(SLOTS)
    ) u_bar (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_quar     (i_quar),
        .i_take     (alloc && in_bar),
        .i_take_slot(free_slot),
        .i_busy     (busy),
        .i_older    (older),
        .i_complete (bar_complete),
        .o_pend_nxt (bar_pend_nxt),
        .o_wait     (bar_wait),
        .o_hold     (bar_hold),
        .o_bar_ready(o_bar_ready),
        .i_bar_done (i_bar_done)
    );
  end else begin : g_no_bar
    assign bar_pend_nxt = 1'b0;
    assign bar_wait = '0;
    assign bar_hold = '0;
    assign o_bar_ready = 1'b0;
  end

  // Take no barrier while one is pending. The AW after a handshake is not
  // known yet, so it could be a barrier as well.
  assign bar_block = bar_pend_nxt && (aw_hs || !i_awvalid || in_bar);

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
  assign pick_take = pick_valid && !b_snp_hold && bq_count < BCNT_W'(BDEPTH);

  // A cancelled write answers SLVERR unless a piece already did worse
  assign b_resp = local_r[pick_slot] ? lresp_r[pick_slot] :
                  cancel_r[pick_slot] && cresp_r[pick_slot] < RESP_SLVERR ? RESP_SLVERR :
                  cresp_r[pick_slot];
  assign bq_in = {id_r[pick_slot], b_resp, pick_slot};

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
  assign {o_bid, o_bresp, b_slot} = bq_head;
  assign b_drop = bdrop_r || (quar_r && !qnew_r[b_slot]);
  assign o_bvalid = bq_valid && !b_drop;
  assign b_pop = bq_valid && (i_bready || b_drop);

  // Tell the tracker that the B went out. Memory-update writes and Evict get
  // no pulse, because their tracker retired at memory B and may be reused.
  logic     bdone_valid_r;
  trk_ref_t bdone_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bdone_valid_r <= 1'b0;
    else
      bdone_valid_r <= b_pop && !local_r[b_slot] && !multi_r[b_slot] && !cancel_r[b_slot] &&
                       !bar_r[b_slot] && !txn_retires_at_b(
          txn_r[b_slot]
      );
  end

  always_ff @(posedge i_clk) begin
    if (b_pop) begin
      bdone_r.slice <= addr_r[b_slot][SLICE_BIT];
      bdone_r.trk   <= trk_r[b_slot];
    end
  end

  // Pieces of a split write retire as they complete; the B follows the last
  logic     [DONE_BITS-1:0] pdone_r;
  logic     [DONE_BITS-1:0] pdone_set;
  logic     [DONE_BITS-1:0] pdone_clr;
  logic                     pdone_any;
  trk_ref_t                 pdone_pick;

  always_comb begin
    pdone_set = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (i_cpl_valid[s] && i_cpl[s].is_write && multi_r[i_cpl[s].slot[SW-1:0]]) begin
        pdone_set[s*NUM_TRK+int'(i_cpl[s].trk)] = 1'b1;
      end
    end
    pdone_pick = '0;
    for (int i = DONE_BITS - 1; i >= 0; i--) begin
      if (pdone_r[i]) pdone_pick = trk_ref_t'(i);
    end
  end

  assign pdone_any = |pdone_r;

  always_comb begin
    pdone_clr = '0;
    if (!bdone_valid_r && pdone_any) pdone_clr[$bits(trk_ref_t)'(pdone_pick)] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pdone_r <= '0;
    else pdone_r <= (pdone_r & ~pdone_clr) | pdone_set;
  end

  assign o_bdone_valid = bdone_valid_r || pdone_any;
  assign o_bdone = bdone_valid_r ? bdone_r : pdone_pick;

  // B acceptance timeout; B responses are then dropped until release
  logic bacc_fire;

  zci_port_wait u_bacc (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wait   (o_bvalid && !i_bready),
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
      pending_hit[i] = busy[i] && mu_r[i] && !delivered_r[i] && !cancel_r[i] &&
                       addr_r[i][ADDR_W-1:LINE_OFS_W] == i_snp_line;
    end
  end

  assign b_snp_hold = i_snp_open && pending_hit[pick_slot];

  assign o_wpend = |pending_hit ||
                   (i_awvalid && in_mu && i_awaddr[ADDR_W-1:LINE_OFS_W] == i_snp_line);

  // Tell the trackers about a cancelled memory-update write
  logic     wcancel_valid_r;
  wcancel_t wcancel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wcancel_valid_r <= 1'b0;
    else wcancel_valid_r <= cancel && !head_drain && head_mu;
  end

  always_ff @(posedge i_clk) begin
    if (cancel) begin
      wcancel_r.port <= port_t'(PORT);
      wcancel_r.line <= addr_r[head_slot][ADDR_W-1:LINE_OFS_W];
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
    else mu_bdone_valid_r <= b_pop && mu_r[b_slot] && !cancel_r[b_slot];
  end

  always_ff @(posedge i_clk) begin
    if (b_pop) begin
      mu_bdone_r.port <= port_t'(PORT);
      mu_bdone_r.line <= addr_r[b_slot][ADDR_W-1:LINE_OFS_W];
    end
  end

  assign o_mu_bdone_valid = mu_bdone_valid_r;
  assign o_mu_bdone = mu_bdone_r;

  // WACK order and slot release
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
      .o_free     (free_valid_in),
      .o_free_slot(ack_slot),
      .o_fire     (ack_fire),
      .o_late     (ack_late)
  );

  assign free_slot_in = ack_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wack_valid_r <= 1'b0;
    end else begin
      wack_valid_r <= !LITE && free_valid_in && !local_r[ack_slot] && !cancel_r[ack_slot] &&
          txn_holds_line(txn_r[ack_slot]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (free_valid_in) begin
      wack_r.slice <= addr_r[ack_slot][SLICE_BIT];
      wack_r.trk   <= trk_r[ack_slot];
    end
  end

  assign o_wack_valid = wack_valid_r;
  assign o_wack = wack_r;

  // Report the write side idle
  logic drained_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) drained_r <= 1'b0;
    else
      drained_r <= !(|busy) && !pdone_any && !bdone_valid_r && !wack_valid_r &&
                   !wcancel_valid_r && !mu_bdone_valid_r;
  end

  assign o_drained = drained_r;

  // Fault events: checker, WACK timeout, B acceptance timeout, W data timeout
  always_comb begin
    o_flt_valid   = {wto_fire, bacc_fire, ack_fire || ack_late, alloc && in_event};
    o_flt[0].code = chk_syn;
    o_flt[0].port = port_t'(PORT);
    o_flt[0].id   = id_t'(i_awid);
    o_flt[0].addr = i_awaddr;
    o_flt[0].chan = CHAN_AW;
    o_flt[1].code = SYN_WACK_TIMEOUT;
    o_flt[1].port = port_t'(PORT);
    o_flt[1].id   = id_t'(id_r[ack_slot]);
    o_flt[1].addr = addr_r[ack_slot];
    o_flt[1].chan = CHAN_B;
    o_flt[2].code = SYN_B_ACCEPT_TIMEOUT;
    o_flt[2].port = port_t'(PORT);
    o_flt[2].id   = id_t'(o_bid);
    o_flt[2].addr = addr_r[b_slot];
    o_flt[2].chan = CHAN_B;
    o_flt[3].code = SYN_WDATA_TIMEOUT;
    o_flt[3].port = port_t'(PORT);
    o_flt[3].id   = id_t'(id_r[head_slot]);
    o_flt[3].addr = addr_r[head_slot];
    o_flt[3].chan = CHAN_W;

    // A late WACK belongs to a retired write, so its event names no ID or address
    if (ack_late) begin
      o_flt[1].code = SYN_LATE_ACK;
      o_flt[1].id   = '0;
      o_flt[1].addr = '0;
    end
  end

`ifndef SYNTHESIS
  a_alloc_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> free_valid);
  a_offer_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_req_valid |-> (offer_mu_r ? mf_valid && req_r.slot[SW-1:0] == mf_head
                                               : nf_valid && req_r.slot[SW-1:0] == nf_head));
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_bvalid && !i_bready |=> (o_bvalid && $stable(
      o_bid
  ) && $stable(
      o_bresp
  )) || b_drop);
  a_fabric_supported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> txn_supported(
      o_req.txn
  ) && txn_is_write(
      o_req.txn
  ));
  a_mu_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accepted && offer_mu_r |-> txn_is_mem_update(
      o_req.txn
  ));
  a_no_ready_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |=> !o_awready);
  a_cancel_not_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cancel && !head_drain && !LITE |-> !sent_any_r[head_slot]);
  a_barrier_not_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_req_valid |-> o_req.txn != TXN_WRITE_BARRIER && !bar_r[req_r.slot[SW-1:0]]);
  a_lite_no_barrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   alloc && LITE |-> !(chk_txn == TXN_WRITE_BARRIER && !in_local));
  a_excl_one_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_req_valid && o_req.excl |-> !multi_r[req_r.slot[SW-1:0]]);
  a_held_not_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_req_valid && !offer_mu_r |-> !bar_hold[req_r.slot[SW-1:0]] ||
                   txn_r[req_r.slot[SW-1:0]] == TXN_EVICT);
  a_no_pulse_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_pop && txn_retires_at_b(
      txn_r[b_slot]
  ) |=> !bdone_valid_r);
`endif

`ifndef SYNTHESIS
  // A slot gets completions only for pieces it sent, and never more than it sent
  for (genvar i = 0; i < SLOTS; i++) begin : g_check
    a_cpl_sent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     cpl_hits[i] != '0 |-> busy[i] && sent_any_r[i]);
    a_cpl_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     PIECE_W'(cpl_hits[i][0]) + PIECE_W'(cpl_hits[i][1]) <= left_r[i]);
  end
`endif

endmodule
