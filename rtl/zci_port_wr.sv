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
    input timeout_t i_ack_timeout,
    input timeout_t i_resp_timeout,
    input logic     i_flt_room,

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

    output logic [2:0] o_flt_valid,
    output flt_t [2:0] o_flt
);

  localparam int PCNT_W = $clog2(SLOTS + 1);
  localparam int BDEPTH = 2;
  localparam int BCNT_W = $clog2(BDEPTH + 1);
  localparam int STEER_W = SW + 1 + WBUF_W + LINE_OFS_W + SIZE_W + BURST_W + LEN_W;
  localparam int BENTRY_W = ID_BITS + RESP_W + SW;

  // Request checker
  txn_e              in_txn;
  logic              in_local;
  logic [RESP_W-1:0] in_resp;
  syn_e              in_syn;
  logic              in_no_wdata;
  logic              in_mu;
  // Writes answer with one B whatever the type
  /* verilator lint_off UNUSEDSIGNAL */
  logic              in_one_beat;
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
      .i_len     (i_awlen),
      .i_size    (i_awsize),
      .i_burst   (i_awburst),
      .o_txn     (in_txn),
      .o_local   (in_local),
      .o_resp    (in_resp),
      .o_syn     (in_syn),
      .o_one_beat(in_one_beat),
      .o_no_wdata(in_no_wdata)
  );

  // AW holding register
  logic                awready_r;
  logic                awready_nxt;
  logic                aw_hs;
  logic                hold_valid_r;
  logic  [ID_BITS-1:0] hold_id_r;
  addr_t               hold_addr_r;
  logic  [  LEN_W-1:0] hold_len_r;
  logic  [ SIZE_W-1:0] hold_size_r;
  logic  [BURST_W-1:0] hold_burst_r;
  logic  [ PROT_W-1:0] hold_prot_r;
  logic  [  QOS_W-1:0] hold_qos_r;
  logic                alloc;
  txn_e                chk_txn;
  logic                chk_local;
  logic  [ RESP_W-1:0] chk_resp;
  syn_e                chk_syn;
  logic                chk_no_wdata;
  logic                can_normal_next;
  logic                can_mu_next;
  logic                flt_room_r;

  assign aw_hs = i_awvalid && awready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      awready_r    <= 1'b0;
      flt_room_r   <= 1'b0;
    end else begin
      flt_room_r   <= i_flt_room;
      hold_valid_r <= aw_hs || (hold_valid_r && !alloc);
      awready_r    <= awready_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_hs) begin
      hold_id_r    <= i_awid;
      hold_addr_r  <= i_awaddr;
      hold_len_r   <= i_awlen;
      hold_size_r  <= i_awsize;
      hold_burst_r <= i_awburst;
      hold_prot_r  <= i_awprot;
      hold_qos_r   <= i_awqos;
      chk_txn      <= in_txn;
      chk_local    <= in_local;
      chk_resp     <= in_resp;
      chk_syn      <= in_syn;
      chk_no_wdata <= in_no_wdata;
    end
  end

  assign o_awready = awready_r;

  // Slot contents
  addr_t                          addr_r           [SLOTS];
  logic  [ID_BITS-1:0]            id_r             [SLOTS];
  txn_e                           txn_r            [SLOTS];
  logic  [  QOS_W-1:0]            qos_r            [SLOTS];
  logic  [ PROT_W-1:0]            prot_r           [SLOTS];
  logic  [ WBUF_W-1:0]            line_r           [SLOTS];
  logic  [ RESP_W-1:0]            lresp_r          [SLOTS];
  logic  [ RESP_W-1:0]            cresp_r          [SLOTS];
  trk_t                           trk_r            [SLOTS];
  logic  [  SLOTS-1:0]            local_r;
  logic  [  SLOTS-1:0]            mu_r;
  logic  [  SLOTS-1:0]            nodata_r;
  logic  [  SLOTS-1:0]            wfull_r;
  logic  [  SLOTS-1:0]            wfull_set;
  logic  [  SLOTS-1:0]            sent_r;
  logic  [  SLOTS-1:0]            sent_set;
  logic  [  SLOTS-1:0]            delivered_r;
  logic  [  SLOTS-1:0]            delivered_set;
  logic  [  SLOTS-1:0]            slice_vec;
  logic  [  SLOTS-1:0]            done_set;
  logic  [  SLOTS-1:0]            cpl_vec;

  // Slot table
  logic                           free_valid;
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
  logic                           is_mu;
  logic                           needs_line;
  logic                           can_normal;
  logic                           can_mu;
  logic  [ WBUF_W-1:0]            alloc_line;
  logic                           steer_push;
  logic  [  LINES-1:0]            line_full;

  // Allocate a slot and, for stored data, a buffer line
  assign is_mu = !LITE && txn_is_mem_update(chk_txn);
  assign needs_line = !chk_local && !chk_no_wdata;
  assign alloc = hold_valid_r && free_valid && (!needs_line || (is_mu ? can_mu : can_normal)) &&
                 (!chk_local || flt_room_r);
  assign steer_push = alloc && !chk_no_wdata;

  zci_slot_table #(
      .SLOTS  (SLOTS),
      .ID_BITS(ID_BITS),
      .AGE    (!LITE)
  ) u_slots (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc       (alloc),
      .i_alloc_id    (hold_id_r),
      .i_alloc_done  (chk_local && chk_no_wdata),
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

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      addr_r[free_slot]   <= hold_addr_r;
      id_r[free_slot]     <= hold_id_r;
      txn_r[free_slot]    <= chk_txn;
      qos_r[free_slot]    <= hold_qos_r;
      prot_r[free_slot]   <= hold_prot_r;
      line_r[free_slot]   <= alloc_line;
      lresp_r[free_slot]  <= chk_resp;
      local_r[free_slot]  <= chk_local;
      mu_r[free_slot]     <= is_mu;
      nodata_r[free_slot] <= chk_no_wdata;
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (i_cpl_valid[s] && i_cpl[s].is_write) begin
        trk_r[i_cpl[s].slot[SW-1:0]]   <= i_cpl[s].trk;
        cresp_r[i_cpl[s].slot[SW-1:0]] <= i_cpl[s].resp[RESP_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wfull_r     <= '0;
      sent_r      <= '0;
      delivered_r <= '0;
    end else begin
      wfull_r     <= wfull_r | wfull_set;
      sent_r      <= sent_r | sent_set;
      delivered_r <= delivered_r | delivered_set;
      if (alloc) begin
        wfull_r[free_slot]     <= chk_no_wdata;
        sent_r[free_slot]      <= 1'b0;
        delivered_r[free_slot] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < SLOTS; i++) slice_vec[i] = addr_r[i][SLICE_BIT];
  end

  // W steering in AW order
  logic [   STEER_W-1:0] steer_in;
  logic [   STEER_W-1:0] steer_head;
  // Checked by assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  steer_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  steer_pop;
  logic [    PCNT_W-1:0] steer_count;
  logic [        SW-1:0] steer_slot;
  logic                  steer_drain;
  logic [    WBUF_W-1:0] steer_line;
  logic [LINE_OFS_W-1:0] steer_off;
  logic [    SIZE_W-1:0] steer_size;
  logic [   BURST_W-1:0] steer_burst;
  logic [     LEN_W-1:0] steer_len;
  logic                  wready_r;
  logic                  w_hs;
  logic                  w_last;
  logic                  wb_wr_valid;
  logic [     LEN_W-1:0] w_cnt_r;
  logic [LINE_OFS_W-1:0] w_off_r;
  logic [LINE_OFS_W-1:0] cur_off;
  logic [LINE_OFS_W-1:0] size_mask;
  logic [LINE_OFS_W-1:0] wrap_mask;
  logic [LINE_OFS_W-1:0] next_off;

  assign steer_in = {
    free_slot,
    chk_local,
    alloc_line,
    hold_addr_r[LINE_OFS_W-1:0],
    hold_size_r,
    hold_burst_r,
    hold_len_r
  };

  zci_fifo #(
      .WIDTH(STEER_W),
      .DEPTH(SLOTS)
  ) u_steer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (steer_push),
      .i_data (steer_in),
      .i_pop  (steer_pop),
      .o_valid(steer_valid),
      .o_data (steer_head),
      .o_count(steer_count)
  );

  assign {steer_slot, steer_drain, steer_line, steer_off, steer_size, steer_burst, steer_len} =
      steer_head;

  assign w_hs = i_wvalid && wready_r;
  assign w_last = w_cnt_r == steer_len;
  assign steer_pop = w_hs && w_last;
  assign wb_wr_valid = w_hs && !steer_drain;

  // Place each beat where its address falls in the line
  assign cur_off = w_cnt_r == '0 ? steer_off : w_off_r;
  assign size_mask = LINE_OFS_W'((7'd1 << steer_size) - 7'd1);
  assign wrap_mask = steer_burst == BURST_WRAP ?
      LINE_OFS_W'((({1'b0, steer_len} + 9'd1) << steer_size) - 9'd1) : '1;
  assign next_off = (cur_off & ~wrap_mask) |
                    (((cur_off & ~size_mask) + (size_mask + LINE_OFS_W'(1))) & wrap_mask);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_cnt_r  <= '0;
      wready_r <= 1'b0;
    end else begin
      if (steer_pop) w_cnt_r <= '0;
      else if (w_hs) w_cnt_r <= w_cnt_r + LEN_W'(1);
      wready_r <= i_init_done && (steer_count + PCNT_W'(steer_push) - PCNT_W'(steer_pop)) != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_hs) w_off_r <= next_off;
  end

  assign o_wready = wready_r;

  // Take an AW only when its slot and buffer line are certain. AXI holds the
  // payload of a waiting AW, so the class seen now is the class taken next
  // cycle, and a memory-update write can use the line kept for it.
  assign in_mu = !LITE && txn_is_mem_update(in_txn);
  assign awready_nxt = i_init_done && !(aw_hs || (hold_valid_r && !alloc)) && free_next &&
                       (can_normal_next || (i_awvalid && in_mu && can_mu_next));

  // Write buffer
  zci_wbuf #(
      .LINES  (LINES),
      .RESERVE(RESERVE)
  ) u_wbuf (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc           (alloc && needs_line),
      .i_alloc_mu        (is_mu),
      .o_alloc_line      (alloc_line),
      .o_can_alloc_normal(can_normal),
      .o_can_alloc_mu    (can_mu),
      .o_can_normal_next (can_normal_next),
      .o_can_mu_next     (can_mu_next),
      .i_wr_valid        (wb_wr_valid),
      .i_wr_line         (steer_line),
      .i_wr_beat         (cur_off[LINE_OFS_W-1-:BEAT_W]),
      .i_wr_data         (i_wdata),
      .i_wr_strb         (i_wstrb),
      .i_rd_valid        (i_wbuf_rd_valid),
      .i_rd_line         (i_wbuf_rd_line),
      .i_rd_beat         (i_wbuf_rd_beat),
      .o_rd_data         (o_wbuf_rd_data),
      .o_rd_strb         (o_wbuf_rd_strb),
      .i_free_valid      (i_wbuf_free_valid),
      .i_free_line       (i_wbuf_free_line),
      .o_line_full       (line_full)
  );

  always_comb begin
    wfull_set = '0;
    cpl_vec   = '0;
    if (steer_pop && !steer_drain) wfull_set[steer_slot] = 1'b1;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (i_cpl_valid[s] && i_cpl[s].is_write) cpl_vec[i_cpl[s].slot[SW-1:0]] = 1'b1;
    end
    done_set = cpl_vec;
    if (steer_pop && steer_drain) done_set[steer_slot] = 1'b1;
  end

  // Request presentation
  logic              nf_push;
  logic              nf_pop;
  logic              nf_valid;
  // The queues check their own bounds
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PCNT_W-1:0] nf_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              mf_valid;
  logic [    SW-1:0] mf_head;
  logic              normal_go;
  logic              mu_go;
  logic              dr1_block;
  logic              accepted;
  logic              offer_mu_r;
  logic              req_valid_r;
  req_t              req_r;
  logic [    SW-1:0] go_slot;
  logic [ SLOTS-1:0] line_eq;

  assign nf_push = alloc && !chk_local && !is_mu;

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
    logic              mf_pop;

    // Memory-update writes get a queue of their own so they can pass older
    // writes that wait for normal trackers. The reserved trackers would
    // otherwise be unreachable behind them.
    assign mf_push = alloc && !chk_local && is_mu;
    assign mf_pop  = accepted && offer_mu_r;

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

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      line_eq[i] = addr_r[i][ADDR_W-1:LINE_OFS_W] == addr_r[mf_head][ADDR_W-1:LINE_OFS_W];
    end
  end

  // A memory-update write never passes an older write to its own line
  assign mu_go = mf_valid && wfull_r[mf_head] &&
                 !(|(older[mf_head] & busy & ~mu_r & ~local_r & ~sent_r & line_eq));

  // Other writes keep their place behind older memory-update writes, and a
  // line-holding write waits while an older same-ID write is open in the other slice
  assign dr1_block = !LITE && txn_holds_line(
      txn_r[nf_head]
  ) && |(older[nf_head] & query_match & sent_r & ~delivered_r &
         (slice_vec ^{SLOTS{addr_r[nf_head][SLICE_BIT]}}));
  assign normal_go = nf_valid && wfull_r[nf_head] && !(mf_valid && older[nf_head][mf_head]) &&
                     !dr1_block;

  // Offer the best queue head again every cycle until the arbiter takes it.
  // The offer can change while it waits, so a memory-update write overtakes a
  // normal write that the arbiter holds back for lack of normal trackers.
  assign accepted = req_valid_r && i_req_ready;
  assign nf_pop = accepted && !offer_mu_r;
  assign go_slot = mu_go ? mf_head : nf_head;

  always_comb begin
    sent_set = '0;
    if (accepted) sent_set[req_r.slot[SW-1:0]] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      offer_mu_r  <= 1'b0;
    end else begin
      req_valid_r <= !accepted && (mu_go || normal_go);
      offer_mu_r  <= mu_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!accepted) begin
      req_r.txn       <= txn_r[go_slot];
      req_r.addr      <= addr_r[go_slot];
      req_r.slot      <= slot_t'(go_slot);
      req_r.id        <= id_t'(id_r[go_slot]);
      req_r.qos       <= qos_r[go_slot];
      req_r.prot      <= prot_r[go_slot];
      req_r.full_line <= !nodata_r[go_slot] && line_full[line_r[go_slot]];
      req_r.wbuf_line <= line_r[go_slot];
    end
    req_r.port <= port_t'(PORT);
    req_r.excl <= 1'b0;
  end

  assign o_req_valid = req_valid_r;
  assign o_req = req_r;

  // B queue
  logic [BENTRY_W-1:0] bq_in;
  logic [BENTRY_W-1:0] bq_head;
  logic                bq_valid;
  logic [  BCNT_W-1:0] bq_count;
  logic                b_hs;
  logic [      SW-1:0] b_slot;

  // Hold the B of a memory-update write while a snoop of its line waits for its CR
  logic b_snp_hold;

  assign pick_take = pick_valid && !b_snp_hold && bq_count < BCNT_W'(BDEPTH);
  assign bq_in = {
    id_r[pick_slot], local_r[pick_slot] ? lresp_r[pick_slot] : cresp_r[pick_slot], pick_slot
  };

  zci_fifo #(
      .WIDTH(BENTRY_W),
      .DEPTH(BDEPTH)
  ) u_bq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (pick_take),
      .i_data (bq_in),
      .i_pop  (b_hs),
      .o_valid(bq_valid),
      .o_data (bq_head),
      .o_count(bq_count)
  );

  assign {o_bid, o_bresp, b_slot} = bq_head;
  assign o_bvalid = bq_valid;
  assign b_hs = bq_valid && i_bready;

  always_comb begin
    delivered_set = '0;
    if (b_hs) delivered_set[b_slot] = 1'b1;
  end

  // Tell the tracker that the B went out
  logic     bdone_valid_r;
  trk_ref_t bdone_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bdone_valid_r <= 1'b0;
    else bdone_valid_r <= b_hs && !local_r[b_slot];
  end

  always_ff @(posedge i_clk) begin
    if (b_hs) begin
      bdone_r.slice <= addr_r[b_slot][SLICE_BIT];
      bdone_r.trk   <= trk_r[b_slot];
    end
  end

  assign o_bdone_valid = bdone_valid_r;
  assign o_bdone = bdone_r;

  // B acceptance timeout
  logic bacc_fire;

  zci_port_wait u_bacc (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wait   (o_bvalid && !i_bready),
      .i_timeout(i_resp_timeout),
      .o_fire   (bacc_fire)
  );

  // Snooped line against pending memory-update writes. A write counts from the
  // cycle its AWVALID is seen, because the master already answers snoops to
  // that line as write-pending while the AW waits.
  logic [SLOTS-1:0] pending_hit;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      pending_hit[i] = busy[i] && mu_r[i] && !local_r[i] && !delivered_r[i] &&
                       addr_r[i][ADDR_W-1:LINE_OFS_W] == i_snp_line;
    end
  end

  assign b_snp_hold = i_snp_open && pending_hit[pick_slot];

  assign o_wpend = |pending_hit ||
                   (hold_valid_r && is_mu && !chk_local &&
                    hold_addr_r[ADDR_W-1:LINE_OFS_W] == i_snp_line) ||
                   (i_awvalid && in_mu && !in_local &&
                    i_awaddr[ADDR_W-1:LINE_OFS_W] == i_snp_line);

  // WACK order and slot release
  logic              ack_fire;
  logic     [SW-1:0] ack_slot;
  logic              wack_valid_r;
  trk_ref_t          wack_r;

  zci_port_ack #(
      .SLOTS(SLOTS),
      .ACKS (!LITE)
  ) u_ack (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_done     (b_hs),
      .i_done_slot(b_slot),
      .i_ack      (i_wack),
      .i_timeout  (i_ack_timeout),
      .o_free     (free_valid_in),
      .o_free_slot(ack_slot),
      .o_fire     (ack_fire)
  );

  assign free_slot_in = ack_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wack_valid_r <= 1'b0;
    end else begin
      wack_valid_r <= !LITE && free_valid_in && !local_r[ack_slot] &&
          (txn_holds_line(txn_r[ack_slot]) || mu_r[ack_slot] || txn_r[ack_slot] == TXN_EVICT);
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

  // Fault events: checker, WACK timeout, B acceptance timeout
  always_comb begin
    o_flt_valid   = {bacc_fire, ack_fire, alloc && chk_local};
    o_flt[0].code = chk_syn;
    o_flt[0].port = port_t'(PORT);
    o_flt[0].id   = id_t'(hold_id_r);
    o_flt[0].addr = hold_addr_r;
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
  end

`ifndef SYNTHESIS
  a_hold_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   hold_valid_r |-> free_valid && (!needs_line || (is_mu ? can_mu : can_normal)));
  a_aw_hold_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_hs |-> !hold_valid_r);
  a_w_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_hs |-> steer_valid);
  a_steer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) steer_count <= PCNT_W'(SLOTS));
  a_cpl_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cpl_vec & ~(busy & sent_r)) == '0);
  a_offer_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_req_valid |-> (offer_mu_r ? mf_valid && req_r.slot[SW-1:0] == mf_head
                                               : nf_valid && req_r.slot[SW-1:0] == nf_head));
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_bvalid && !i_bready |=> o_bvalid && $stable(
      o_bid
  ) && $stable(
      o_bresp
  ));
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_init_done |=> !o_awready && !o_wready);
`endif

endmodule
