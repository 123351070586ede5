// Port read channel

module zci_port_rd
  import zci_pkg::*;
#(
    parameter int PORT = 0,
    parameter bit LITE = 1'b0,
    parameter int ID_BITS = ACE_ID_W,
    parameter int SLOTS = ACE_RD_SLOTS,
    parameter int RRESP_BITS = RRESP_ACE_W,
    localparam int SW = $clog2(SLOTS)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_init_done,
    input logic     i_enable,
    input timeout_t i_ack_timeout,
    input timeout_t i_resp_timeout,
    input logic     i_flt_room,

    input  logic                  i_arvalid,
    output logic                  o_arready,
    input  logic  [  ID_BITS-1:0] i_arid,
    input  addr_t                 i_araddr,
    input  logic  [    LEN_W-1:0] i_arlen,
    input  logic  [   SIZE_W-1:0] i_arsize,
    input  logic  [  BURST_W-1:0] i_arburst,
    input  logic                  i_arlock,
    input  logic  [   PROT_W-1:0] i_arprot,
    input  logic  [    QOS_W-1:0] i_arqos,
    input  logic  [ARSNOOP_W-1:0] i_arsnoop,
    input  logic  [ DOMAIN_W-1:0] i_ardomain,
    input  logic  [    BAR_W-1:0] i_arbar,

    output logic                   o_rvalid,
    input  logic                   i_rready,
    output logic  [   ID_BITS-1:0] o_rid,
    output data_t                  o_rdata,
    output logic  [RRESP_BITS-1:0] o_rresp,
    output logic                   o_rlast,
    input  logic                   i_rack,

    output logic o_req_valid,
    output req_t o_req,
    input  logic i_req_ready,

    input logic [NUM_SLICES-1:0] i_cpl_valid,
    input cpl_t [NUM_SLICES-1:0] i_cpl,

    output logic      o_lbr_valid,
    output lbuf_ref_t o_lbr,
    input  logic      i_lbr_ready,
    // Data always follows one cycle after the beat is accepted, so the valid is only checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      i_lbr_data_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  data_t     i_lbr_data,

    output logic     o_rdone_valid,
    output trk_ref_t o_rdone,
    output logic     o_rack_valid,
    output trk_ref_t o_rack,

    output logic [2:0] o_flt_valid,
    output flt_t [2:0] o_flt
);

  localparam int RDEPTH = 4;
  localparam int RCNT_W = $clog2(RDEPTH + 1);
  localparam int PCNT_W = $clog2(SLOTS + 1);
  localparam int LEFT_W = LEN_W + 1;
  localparam int RENTRY_W = ID_BITS + RRESP_BITS + 1 + SW + DATA_W;

  // Request checker
  txn_e              chk_txn;
  logic              chk_local;
  logic [RESP_W-1:0] chk_resp;
  syn_e              chk_syn;
  logic              chk_one_beat;
  // Reads carry no W data
  /* verilator lint_off UNUSEDSIGNAL */
  logic              chk_no_wdata;
  /* verilator lint_on UNUSEDSIGNAL */

  zci_port_check #(
      .LITE (LITE),
      .WRITE(1'b0)
  ) u_check (
      .i_enable  (i_enable),
      .i_snoop   (i_arsnoop),
      .i_domain  (i_ardomain),
      .i_bar     (i_arbar),
      .i_lock    (i_arlock),
      .i_offset  (i_araddr[LINE_OFS_W-1:0]),
      .i_len     (i_arlen),
      .i_size    (i_arsize),
      .i_burst   (i_arburst),
      .o_txn     (chk_txn),
      .o_local   (chk_local),
      .o_resp    (chk_resp),
      .o_syn     (chk_syn),
      .o_one_beat(chk_one_beat),
      .o_no_wdata(chk_no_wdata)
  );

  // Slot contents
  addr_t                             addr_r        [SLOTS];
  logic  [   ID_BITS-1:0]            id_r          [SLOTS];
  logic  [     LEN_W-1:0]            len_r         [SLOTS];
  logic  [    SIZE_W-1:0]            size_r        [SLOTS];
  logic  [   BURST_W-1:0]            burst_r       [SLOTS];
  txn_e                              txn_r         [SLOTS];
  logic  [     QOS_W-1:0]            qos_r         [SLOTS];
  logic  [    PROT_W-1:0]            prot_r        [SLOTS];
  logic  [    RESP_W-1:0]            lresp_r       [SLOTS];
  trk_t                              trk_r         [SLOTS];
  logic  [RRESP_BITS-1:0]            cresp_r       [SLOTS];
  logic  [     SLOTS-1:0]            local_r;
  logic  [     SLOTS-1:0]            has_data_r;
  logic  [     SLOTS-1:0]            sent_r;
  logic  [     SLOTS-1:0]            sent_set;
  logic  [     SLOTS-1:0]            delivered_r;
  logic  [     SLOTS-1:0]            delivered_set;
  logic  [     SLOTS-1:0]            slice_vec;
  logic  [     SLOTS-1:0]            one_r;
  logic  [        SW-1:0]            head_slot;

  // Response engine state
  logic                              act_r;
  logic  [        SW-1:0]            act_slot_r;
  logic  [    LEFT_W-1:0]            act_left_r;
  logic  [LINE_OFS_W-1:0]            act_off_r;
  logic  [    SIZE_W-1:0]            act_size_r;
  logic  [LINE_OFS_W-1:0]            act_wrap_r;
  logic                              act_fetch_r;
  logic                              act_slice_r;
  trk_t                              act_trk_r;
  logic  [RRESP_BITS-1:0]            act_resp_r;
  logic  [   ID_BITS-1:0]            act_id_r;
  logic                              credit;
  logic                              issue;
  logic                              issue_last;
  logic  [LINE_OFS_W-1:0]            size_mask;
  logic  [LINE_OFS_W-1:0]            next_off;
  logic  [LINE_OFS_W-1:0]            pick_total;
  logic  [RRESP_BITS-1:0]            lresp_wide;
  logic  [    RCNT_W-1:0]            rf_count;
  logic                              p1_valid_r;
  logic                              p1_fetch_r;
  logic                              p1_last_r;
  logic  [        SW-1:0]            p1_slot_r;
  logic  [   ID_BITS-1:0]            p1_id_r;
  logic  [RRESP_BITS-1:0]            p1_resp_r;

  // Slot table
  logic                              arready_r;
  logic                              ar_hs;
  // Checked by assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              free_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [        SW-1:0]            free_slot;
  logic                              free_next;
  logic  [     SLOTS-1:0]            alloc_match;
  logic  [     SLOTS-1:0]            query_match;
  logic  [     SLOTS-1:0]            done_set;
  logic                              pick_valid;
  logic  [        SW-1:0]            pick_slot;
  logic                              pick_take;
  logic                              fast_valid;
  logic  [        SW-1:0]            fast_slot;
  logic                              fast_take;
  logic  [        SW-1:0]            load_slot;
  // The port, slot and channel of the completion are already known
  /* verilator lint_off UNUSEDSIGNAL */
  cpl_t                              fast_cpl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              release_valid;
  logic                              free_valid_in;
  logic  [        SW-1:0]            free_slot_in;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [     SLOTS-1:0]            busy;
  /* verilator lint_on UNUSEDSIGNAL */
  // Reads are presented in order, so no age matrix is kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [     SLOTS-1:0][SLOTS-1:0] older_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ar_hs = i_arvalid && arready_r;

  zci_slot_table #(
      .SLOTS  (SLOTS),
      .ID_BITS(ID_BITS),
      .AGE    (1'b0),
      .EARLY  (1'b1)
  ) u_slots (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc       (ar_hs),
      .i_alloc_id    (i_arid),
      .i_alloc_done  (chk_local),
      .o_free_valid  (free_valid),
      .o_free_slot   (free_slot),
      .o_free_next   (free_next),
      .o_alloc_match (alloc_match),
      .i_query_id    (id_r[head_slot]),
      .o_query_match (query_match),
      .i_done_set    (done_set),
      .o_pick_valid  (pick_valid),
      .o_pick_slot   (pick_slot),
      .i_pick_take   (pick_take),
      .o_fast_valid  (fast_valid),
      .o_fast_slot   (fast_slot),
      .i_fast_take   (fast_take),
      .i_release     (release_valid),
      .i_release_slot(act_slot_r),
      .i_free        (free_valid_in),
      .i_free_slot   (free_slot_in),
      .o_busy        (busy),
      .o_older       (older_unused)
  );

  always_ff @(posedge i_clk) begin
    if (ar_hs) begin
      addr_r[free_slot]  <= i_araddr;
      id_r[free_slot]    <= i_arid;
      len_r[free_slot]   <= i_arlen;
      size_r[free_slot]  <= i_arsize;
      burst_r[free_slot] <= i_arburst;
      txn_r[free_slot]   <= chk_txn;
      qos_r[free_slot]   <= i_arqos;
      prot_r[free_slot]  <= i_arprot;
      lresp_r[free_slot] <= chk_resp;
      local_r[free_slot] <= chk_local;
      one_r[free_slot]   <= chk_one_beat;
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (i_cpl_valid[s] && !i_cpl[s].is_write) begin
        trk_r[i_cpl[s].slot[SW-1:0]]      <= i_cpl[s].trk;
        cresp_r[i_cpl[s].slot[SW-1:0]]    <= i_cpl[s].resp[RRESP_BITS-1:0];
        has_data_r[i_cpl[s].slot[SW-1:0]] <= i_cpl[s].has_data;
      end
    end
  end

  always_comb begin
    done_set = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (i_cpl_valid[s] && !i_cpl[s].is_write) done_set[i_cpl[s].slot[SW-1:0]] = 1'b1;
    end
    for (int i = 0; i < SLOTS; i++) slice_vec[i] = addr_r[i][SLICE_BIT];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r      <= '0;
      delivered_r <= '0;
    end else begin
      sent_r      <= sent_r | sent_set;
      delivered_r <= delivered_r | delivered_set;
      if (ar_hs) begin
        sent_r[free_slot]      <= sent_set[free_slot];
        delivered_r[free_slot] <= 1'b0;
      end
    end
  end

  // Request presentation in acceptance order
  logic              pf_push;
  logic              pf_pop;
  logic              pf_valid;
  // The queues check their own bounds
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PCNT_W-1:0] pf_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              out_free;
  logic              head_block;
  logic              new_block;
  logic              new_fabric;
  logic              bypass;
  logic              req_valid_r;
  req_t              req_r;

  zci_fifo #(
      .WIDTH(SW),
      .DEPTH(SLOTS)
  ) u_present (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (pf_push),
      .i_data (free_slot),
      .i_pop  (pf_pop),
      .o_valid(pf_valid),
      .o_data (head_slot),
      .o_count(pf_count)
  );

  // Hold a line-holding read while an older same-ID read is open in the other slice
  assign head_block = !LITE && txn_holds_line(
      txn_r[head_slot]
  ) && |(query_match & sent_r & ~delivered_r & (slice_vec ^{SLOTS{addr_r[head_slot][SLICE_BIT]}}));
  assign new_block = !LITE && txn_holds_line(
      chk_txn
  ) && |(alloc_match & sent_r & ~delivered_r & (slice_vec ^{SLOTS{i_araddr[SLICE_BIT]}}));

  assign out_free = !req_valid_r || i_req_ready;
  assign new_fabric = ar_hs && !chk_local;
  assign pf_pop = pf_valid && !head_block && out_free;
  assign bypass = new_fabric && !pf_valid && !new_block && out_free;
  assign pf_push = new_fabric && !bypass;

  always_comb begin
    sent_set = '0;
    if (pf_pop) sent_set[head_slot] = 1'b1;
    if (bypass) sent_set[free_slot] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      if (pf_pop || bypass) req_valid_r <= 1'b1;
      else if (i_req_ready) req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pf_pop) begin
      req_r.txn  <= txn_r[head_slot];
      req_r.addr <= addr_r[head_slot];
      req_r.slot <= slot_t'(head_slot);
      req_r.id   <= id_t'(id_r[head_slot]);
      req_r.qos  <= qos_r[head_slot];
      req_r.prot <= prot_r[head_slot];
    end else if (bypass) begin
      req_r.txn  <= chk_txn;
      req_r.addr <= i_araddr;
      req_r.slot <= slot_t'(free_slot);
      req_r.id   <= id_t'(i_arid);
      req_r.qos  <= i_arqos;
      req_r.prot <= i_arprot;
    end
    req_r.port      <= port_t'(PORT);
    req_r.excl      <= 1'b0;
    req_r.full_line <= 1'b0;
    req_r.wbuf_line <= '0;
  end

  assign o_req_valid = req_valid_r;
  assign o_req = req_r;

  // Ready for a new AR when a slot and room for its fault event will be free
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) arready_r <= 1'b0;
    else arready_r <= i_init_done && free_next && i_flt_room;
  end

  assign o_arready = arready_r;

  // Response engine, one transaction at a time
  assign credit = rf_count + RCNT_W'(p1_valid_r) < RCNT_W'(RDEPTH);
  assign issue = act_r && credit && (!act_fetch_r || i_lbr_ready);
  assign issue_last = issue && act_left_r == LEFT_W'(1);
  assign pick_take = pick_valid && (!act_r || issue_last);
  assign fast_take = fast_valid && !pick_valid && (!act_r || issue_last);
  assign load_slot = pick_take ? pick_slot : fast_slot;

  // A slot started in its completion cycle takes its tracker and response from the completion
  always_comb begin
    fast_cpl = i_cpl[0];
    for (int s = 1; s < NUM_SLICES; s++) begin
      if (i_cpl_valid[s] && !i_cpl[s].is_write && i_cpl[s].slot[SW-1:0] == fast_slot) begin
        fast_cpl = i_cpl[s];
      end
    end
  end
  assign release_valid = issue_last;

  // Step the beat address, wrapping inside the burst for WRAP
  assign size_mask = LINE_OFS_W'((7'd1 << act_size_r) - 7'd1);
  assign next_off = (act_off_r & ~act_wrap_r) |
                    (((act_off_r & ~size_mask) + (size_mask + LINE_OFS_W'(1))) & act_wrap_r);
  assign pick_total = LINE_OFS_W'((({1'b0, len_r[load_slot]} + 9'd1) << size_r[load_slot]) - 9'd1);

  always_comb begin
    lresp_wide = '0;
    lresp_wide[RESP_W-1:0] = lresp_r[load_slot];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r <= 1'b0;
    end else begin
      if (pick_take || fast_take) act_r <= 1'b1;
      else if (issue_last) act_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_take || fast_take) begin
      act_slot_r  <= load_slot;
      act_left_r  <= one_r[load_slot] ? LEFT_W'(1) : LEFT_W'(len_r[load_slot]) + LEFT_W'(1);
      act_off_r   <= addr_r[load_slot][LINE_OFS_W-1:0];
      act_size_r  <= size_r[load_slot];
      act_wrap_r  <= burst_r[load_slot] == BURST_WRAP ? pick_total : '1;
      act_slice_r <= addr_r[load_slot][SLICE_BIT];
      act_id_r    <= id_r[load_slot];
      if (pick_take) begin
        act_fetch_r <= !local_r[load_slot] && has_data_r[load_slot];
        act_trk_r   <= trk_r[load_slot];
        act_resp_r  <= local_r[load_slot] ? lresp_wide : cresp_r[load_slot];
      end else begin
        act_fetch_r <= fast_cpl.has_data;
        act_trk_r   <= fast_cpl.trk;
        act_resp_r  <= fast_cpl.resp[RRESP_BITS-1:0];
      end
    end else if (issue) begin
      act_left_r <= act_left_r - LEFT_W'(1);
      act_off_r  <= next_off;
    end
  end

  assign o_lbr_valid = act_r && act_fetch_r && credit;
  assign o_lbr.slice = act_slice_r;
  assign o_lbr.trk   = act_trk_r;
  assign o_lbr.beat  = act_off_r[LINE_OFS_W-1-:BEAT_W];

  // Meet the line buffer data one cycle after the beat is issued
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) p1_valid_r <= 1'b0;
    else p1_valid_r <= issue;
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      p1_fetch_r <= act_fetch_r;
      p1_last_r  <= act_left_r == LEFT_W'(1);
      p1_slot_r  <= act_slot_r;
      p1_id_r    <= act_id_r;
      p1_resp_r  <= act_resp_r;
    end
  end

  // R output queue
  logic [RENTRY_W-1:0] rf_in;
  logic [RENTRY_W-1:0] rf_head;
  logic                rf_valid;
  logic                r_hs;
  logic                r_last_hs;
  logic [      SW-1:0] r_slot;

  assign rf_in = {p1_id_r, p1_resp_r, p1_last_r, p1_slot_r, p1_fetch_r ? i_lbr_data : '0};

  zci_fifo #(
      .WIDTH(RENTRY_W),
      .DEPTH(RDEPTH)
  ) u_rq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (p1_valid_r),
      .i_data (rf_in),
      .i_pop  (r_hs),
      .o_valid(rf_valid),
      .o_data (rf_head),
      .o_count(rf_count)
  );

  assign {o_rid, o_rresp, o_rlast, r_slot, o_rdata} = rf_head;
  assign o_rvalid = rf_valid;
  assign r_hs = rf_valid && i_rready;
  assign r_last_hs = r_hs && o_rlast;

  always_comb begin
    delivered_set = '0;
    if (r_last_hs) delivered_set[r_slot] = 1'b1;
  end

  // Tell the tracker that the data went out
  logic     rdone_valid_r;
  trk_ref_t rdone_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rdone_valid_r <= 1'b0;
    else rdone_valid_r <= r_last_hs && !local_r[r_slot];
  end

  always_ff @(posedge i_clk) begin
    if (r_last_hs) begin
      rdone_r.slice <= addr_r[r_slot][SLICE_BIT];
      rdone_r.trk   <= trk_r[r_slot];
    end
  end

  assign o_rdone_valid = rdone_valid_r;
  assign o_rdone = rdone_r;

  // R acceptance timeout
  logic racc_fire;

  zci_port_wait u_racc (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wait   (o_rvalid && !i_rready),
      .i_timeout(i_resp_timeout),
      .o_fire   (racc_fire)
  );

  // RACK order and slot release
  logic              ack_fire;
  logic     [SW-1:0] ack_slot;
  logic              rack_valid_r;
  trk_ref_t          rack_r;

  zci_port_ack #(
      .SLOTS(SLOTS),
      .ACKS (!LITE)
  ) u_ack (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_done     (r_last_hs),
      .i_done_slot(r_slot),
      .i_ack      (i_rack),
      .i_timeout  (i_ack_timeout),
      .o_free     (free_valid_in),
      .o_free_slot(ack_slot),
      .o_fire     (ack_fire)
  );

  assign free_slot_in = ack_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rack_valid_r <= 1'b0;
    end else begin
      rack_valid_r <= !LITE && free_valid_in && !local_r[ack_slot] &&
          txn_holds_line(txn_r[ack_slot]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (free_valid_in) begin
      rack_r.slice <= addr_r[ack_slot][SLICE_BIT];
      rack_r.trk   <= trk_r[ack_slot];
    end
  end

  assign o_rack_valid = rack_valid_r;
  assign o_rack = rack_r;

  // Fault events: checker, RACK timeout, R acceptance timeout
  always_comb begin
    o_flt_valid   = {racc_fire, ack_fire, ar_hs && chk_local};
    o_flt[0].code = chk_syn;
    o_flt[0].port = port_t'(PORT);
    o_flt[0].id   = id_t'(i_arid);
    o_flt[0].addr = i_araddr;
    o_flt[0].chan = CHAN_AR;
    o_flt[1].code = SYN_RACK_TIMEOUT;
    o_flt[1].port = port_t'(PORT);
    o_flt[1].id   = id_t'(id_r[ack_slot]);
    o_flt[1].addr = addr_r[ack_slot];
    o_flt[1].chan = CHAN_R;
    o_flt[2].code = SYN_R_ACCEPT_TIMEOUT;
    o_flt[2].port = port_t'(PORT);
    o_flt[2].id   = id_t'(o_rid);
    o_flt[2].addr = addr_r[r_slot];
    o_flt[2].chan = CHAN_R;
  end

`ifndef SYNTHESIS
  a_ar_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_hs |-> free_valid);
  a_lbr_data_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_lbr_data_valid == (p1_valid_r && p1_fetch_r));
  a_cpl_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (done_set & ~(busy & sent_r)) == '0);
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_cpl_check
    a_cpl_slice :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (i_cpl_valid[s] && !i_cpl[s].is_write) |->
                     addr_r[i_cpl[s].slot[SW-1:0]][SLICE_BIT] == 1'(s));
  end
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
  a_lbr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_lbr_valid && !i_lbr_ready |=> o_lbr_valid && $stable(
      o_lbr
  ));
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rvalid && !i_rready |=> o_rvalid && $stable(
      o_rdata
  ) && $stable(
      o_rid
  ));
  a_fabric_supported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> txn_supported(
      o_req.txn
  ) && !txn_is_write(
      o_req.txn
  ));
  a_no_ready_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |=> !o_arready);
`endif

endmodule
