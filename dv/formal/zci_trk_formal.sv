// Tracker formal harness

module zci_trk_formal
  import zci_pkg::*;
  import zci_trk_pkg::*;
#(
    parameter int TRACKERS           = 8,
    parameter int RESERVE_MU         = 1,
    parameter int RESERVE_EVICT      = 1,
    parameter int LINE_TAGS_W        = 2,
    parameter bit BOUNDED            = 0,
    parameter int ANSWER_LIMIT       = 2,
    parameter int RETIRE_LIMIT       = 64,
    parameter int ALLOC_CYCLES       = 0,
    parameter bit CHECK_RELEASED_ALT = 1,
    parameter bit WRITE_PENDING      = 1,
    parameter bit INVARIANTS         = 1
) (
    input logic i_clk,

    // Free inputs, constrained below
    input logic                        i_alloc_valid,
    input req_t                        i_alloc_req,
    input logic                        i_wdata_done_valid,
    input trk_t                        i_wdata_done_trk,
    input logic                        i_lkp_ready,
    input sf_lkp_rsp_t                 i_lkp_rsp,
    input logic                        i_upd_ready,
    input logic                        i_snp_ready,
    input logic                        i_snp_rsp_valid,
    input snp_rsp_t                    i_snp_rsp,
    input logic                        i_mem_rd_ready,
    input logic                        i_mem_wr_ready,
    input logic                        i_mem_rbeat_valid,
    input mem_rbeat_t                  i_mem_rbeat,
    input logic                        i_mem_b_valid,
    input mem_b_t                      i_mem_b,
    input logic                        i_cpl_ready,
    input logic        [NUM_PORTS-1:0] i_rdone_valid,

    input trk_ref_t [ NUM_PORTS-1:0] i_rdone,
    // Line buffer writes only produce read-data notices, which nothing here checks
    input logic     [LBUF_BANKS-1:0] i_lbuf_wr_valid,
    input lbuf_rd_t [LBUF_BANKS-1:0] i_lbuf_wr,

    input logic     [NUM_PORTS-1:0] i_bdone_valid,
    input trk_ref_t [NUM_PORTS-1:0] i_bdone,
    input logic     [  NUM_ACE-1:0] i_rack_valid,
    input trk_ref_t [  NUM_ACE-1:0] i_rack,
    input logic     [  NUM_ACE-1:0] i_wack_valid,
    input trk_ref_t [  NUM_ACE-1:0] i_wack,
    input logic     [  NUM_ACE-1:0] i_wcancel_valid,
    input wcancel_t [  NUM_ACE-1:0] i_wcancel,
    input logic     [  NUM_ACE-1:0] i_mu_bdone_valid,
    input wcancel_t [  NUM_ACE-1:0] i_mu_bdone
);

  localparam int SLICE = 0;
  localparam int WAIT_W = $clog2(ANSWER_LIMIT + 1) + 1;
  localparam int AGE_W = $clog2(RETIRE_LIMIT + 1) + 1;

  typedef logic [TRACKERS-1:0] trk_vec_t;

  // Reset for the first cycle
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;
  assign rst_n = started_r;

  // Tracker under proof
  trk_t                          alloc_idx;
  logic        [ALLOC_KINDS-1:0] can_alloc_normal;
  logic        [ALLOC_KINDS-1:0] can_alloc_mu;
  logic        [  NUM_PORTS-1:0] port_ok;
  logic        [  NUM_PORTS-1:0] port_next_ok;
  logic                          lkp_valid;
  sf_lkp_req_t                   lkp;
  logic                          upd_valid;
  sf_upd_t                       upd;
  logic                          snp_valid;
  snp_req_t                      snp;
  logic                          mem_rd_valid;
  mem_req_t                      mem_rd;
  logic                          mem_wr_valid;
  mem_req_t                      mem_wr;
  logic                          cpl_valid;
  cpl_t                          cpl;
  logic                          lbuf_clear_valid;
  trk_t                          lbuf_clear_trk;
  logic                          flt_valid;
  flt_t                          flt;
  logic        [    NUM_ACE-1:0] port_wait;
  sf_lkp_rsp_t                   lkp_rsp;
  logic                          lkp_rsp_valid;

  zci_trk #(
      .SLICE        (SLICE),
      .TRACKERS     (TRACKERS),
      .RESERVE_MU   (RESERVE_MU),
      .RESERVE_EVICT(RESERVE_EVICT)
  ) u_trk (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_alloc_valid     (i_alloc_valid),
      .i_alloc_req       (i_alloc_req),
      .o_alloc_idx       (alloc_idx),
      .o_can_alloc_normal(can_alloc_normal),
      .o_can_alloc_mu    (can_alloc_mu),
      .o_port_ok         (port_ok),
      .o_port_next_ok    (port_next_ok),
      .i_quota           (TRK_CNT_W'(QUOTA_DEFAULT)),
      .i_wdata_done_valid(i_wdata_done_valid),
      .i_wdata_done_trk  (i_wdata_done_trk),
      .o_lkp_valid       (lkp_valid),
      .o_lkp             (lkp),
      .i_lkp_ready       (i_lkp_ready),
      .i_lkp_rsp_valid   (lkp_rsp_valid),
      .i_lkp_rsp         (lkp_rsp),
      .o_upd_valid       (upd_valid),
      .o_upd             (upd),
      .i_upd_ready       (i_upd_ready),
      .o_snp_valid       (snp_valid),
      .o_snp             (snp),
      .i_snp_ready       (i_snp_ready),
      .i_snp_rsp_valid   (i_snp_rsp_valid),
      .i_snp_rsp         (i_snp_rsp),
      .o_mem_rd_valid    (mem_rd_valid),
      .o_mem_rd          (mem_rd),
      .i_mem_rd_ready    (i_mem_rd_ready),
      .o_mem_wr_valid    (mem_wr_valid),
      .o_mem_wr          (mem_wr),
      .i_mem_wr_ready    (i_mem_wr_ready),
      .i_mem_rbeat_valid (i_mem_rbeat_valid),
      .i_mem_rbeat       (i_mem_rbeat),
      .i_mem_b_valid     (i_mem_b_valid),
      .i_mem_b           (i_mem_b),
      .o_cpl_valid       (cpl_valid),
      .o_cpl             (cpl),
      .i_cpl_ready       (i_cpl_ready),
      .i_lbuf_wr_valid   (i_lbuf_wr_valid),
      .i_lbuf_wr         (i_lbuf_wr),
      .o_note_valid      (),
      .o_note            (),
      .i_rdone_valid     (i_rdone_valid),
      .i_rdone           (i_rdone),
      .i_bdone_valid     (i_bdone_valid),
      .i_bdone           (i_bdone),
      .i_rack_valid      (i_rack_valid),
      .i_rack            (i_rack),
      .i_wack_valid      (i_wack_valid),
      .i_wack            (i_wack),
      .i_wcancel_valid   (i_wcancel_valid),
      .i_wcancel         (i_wcancel),
      .i_mu_bdone_valid  (i_mu_bdone_valid),
      .i_mu_bdone        (i_mu_bdone),
      .o_lbuf_clear_valid(lbuf_clear_valid),
      .o_lbuf_clear_trk  (lbuf_clear_trk),
      .o_flt_valid       (flt_valid),
      .o_flt             (flt),
      .o_port_wait       (port_wait)
  );

  // Lines of the proof: one set of slice 0, and tags that differ in their low bits only
  function automatic logic line_in_scope(line_addr_t line);
    return line[LINE_ADDR_W-1:LINE_TAGS_W+SF_SET_W+1] == '0 && line[SF_SET_W:0] == '0;
  endfunction

  function automatic logic txn_allowed(txn_e txn, port_t port);
    logic ace_only;
    logic both;
    ace_only = txn inside {TXN_READ_CLEAN, TXN_READ_NOT_SHARED_DIRTY, TXN_READ_SHARED,
                           TXN_READ_UNIQUE, TXN_CLEAN_UNIQUE, TXN_MAKE_UNIQUE, TXN_WRITE_BACK,
                           TXN_WRITE_CLEAN, TXN_WRITE_EVICT, TXN_EVICT};
    both = txn inside {TXN_READ_NO_SNOOP, TXN_READ_ONCE, TXN_CLEAN_SHARED, TXN_CLEAN_INVALID,
                       TXN_MAKE_INVALID, TXN_WRITE_NO_SNOOP, TXN_WRITE_UNIQUE,
                       TXN_WRITE_LINE_UNIQUE};
    return both || (ace_only && port < PORT_W'(NUM_ACE));
  endfunction

  // Record each allocation as the arbiter and the ports see it
  txn_e  [TRACKERS-1:0] rec_txn_r;
  port_t [TRACKERS-1:0] rec_port_r;
  logic                 alloc_mu;
  logic                 can_normal_r;
  logic                 can_mu_r;

  int                   alloc_kind;

  assign alloc_mu   = txn_is_mem_update(i_alloc_req.txn) && i_alloc_req.port < PORT_W'(NUM_ACE);
  assign alloc_kind = !i_alloc_valid ? ALLOC_NONE : alloc_mu ? ALLOC_MU : ALLOC_NORMAL;

  // Select the checks by the allocation in flight, as the arbiter does
  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      rec_txn_r[alloc_idx]  <= i_alloc_req.txn;
      rec_port_r[alloc_idx] <= i_alloc_req.port;
    end
    can_normal_r <= rst_n && can_alloc_normal[alloc_kind];
    can_mu_r     <= rst_n && can_alloc_mu[alloc_kind];
  end

  // Answers owed to the tracker, one flag per tracker
  trk_vec_t                              owe_wdata_r;
  trk_vec_t                              owe_rd_r;
  logic     [TRACKERS-1:0][         1:0] rd_beat_r;
  trk_vec_t                              owe_b_r;
  trk_vec_t                              owe_snp_r;
  trk_vec_t                              owe_rdone_r;
  trk_vec_t                              owe_bdone_r;
  trk_vec_t                              owe_rack_r;
  trk_vec_t                              owe_wack_r;
  trk_vec_t                              cpl_seen_r;
  logic     [         2:0][TRACKERS-1:0] lkp_pipe_r;
  logic     [         2:0][ SF_WAYS-1:0] mask_pipe_r;
  sf_tag_t  [         2:0]               tag_pipe_r;
  logic                                  lkp_sent;

  assign lkp_sent = lkp_valid && i_lkp_ready;

  function automatic logic in_range(trk_t trk);
    return int'(trk) < TRACKERS;
  endfunction

  function automatic trk_vec_t pick(logic valid, trk_t trk);
    return valid ? trk_vec_t'(1) << trk : '0;
  endfunction

  trk_vec_t rdone_pick;
  trk_vec_t bdone_pick;
  trk_vec_t rack_pick;
  trk_vec_t wack_pick;
  trk_vec_t cpl_take;
  logic     cpl_retires;

  always_comb begin
    rdone_pick = '0;
    bdone_pick = '0;
    rack_pick  = '0;
    wack_pick  = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rdone_pick = rdone_pick | pick(i_rdone_valid[p], i_rdone[p].trk);
      bdone_pick = bdone_pick | pick(i_bdone_valid[p], i_bdone[p].trk);
    end
    for (int p = 0; p < NUM_ACE; p++) begin
      rack_pick = rack_pick | pick(i_rack_valid[p], i_rack[p].trk);
      wack_pick = wack_pick | pick(i_wack_valid[p], i_wack[p].trk);
    end
    cpl_take    = pick(cpl_valid && i_cpl_ready, cpl.trk);
    cpl_retires = txn_retires_at_b(rec_txn_r[cpl.trk]) && rec_port_r[cpl.trk] < PORT_W'(NUM_ACE);
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      owe_wdata_r <= '0;
      owe_rd_r    <= '0;
      owe_b_r     <= '0;
      owe_snp_r   <= '0;
      owe_rdone_r <= '0;
      owe_bdone_r <= '0;
      owe_rack_r  <= '0;
      owe_wack_r  <= '0;
      cpl_seen_r  <= '0;
      rd_beat_r   <= '0;
      lkp_pipe_r  <= '0;
    end else begin
      lkp_pipe_r[0] <= pick(lkp_sent, lkp.trk);
      lkp_pipe_r[1] <= lkp_pipe_r[0];
      lkp_pipe_r[2] <= lkp_pipe_r[1];
      mask_pipe_r[0] <= lkp.lock_mask;
      mask_pipe_r[1] <= mask_pipe_r[0];
      mask_pipe_r[2] <= mask_pipe_r[1];
      tag_pipe_r[0] <= line_tag(lkp.line);
      tag_pipe_r[1] <= tag_pipe_r[0];
      tag_pipe_r[2] <= tag_pipe_r[1];

      owe_wdata_r <= owe_wdata_r & ~pick(i_wdata_done_valid, i_wdata_done_trk);
      owe_rd_r <= owe_rd_r & ~pick(
          i_mem_rbeat_valid && i_mem_rbeat.last, i_mem_rbeat.trk
      ) | pick(
          mem_rd_valid && i_mem_rd_ready, mem_rd.trk
      );
      owe_b_r <= owe_b_r & ~pick(
          i_mem_b_valid, i_mem_b.trk
      ) | pick(
          mem_wr_valid && i_mem_wr_ready, mem_wr.trk
      );
      owe_snp_r <= owe_snp_r & ~pick(
          i_snp_rsp_valid, i_snp_rsp.trk
      ) | pick(
          snp_valid && i_snp_ready, snp.trk
      );
      owe_rdone_r <= owe_rdone_r & ~rdone_pick | (cpl.is_write ? '0 : cpl_take);
      owe_bdone_r <= owe_bdone_r & ~bdone_pick | (cpl.is_write && !cpl_retires ? cpl_take : '0);
      owe_rack_r <= owe_rack_r & ~rack_pick;
      owe_wack_r <= owe_wack_r & ~wack_pick;
      cpl_seen_r <= cpl_seen_r | cpl_take;
      if (i_mem_rbeat_valid) rd_beat_r[i_mem_rbeat.trk] <= rd_beat_r[i_mem_rbeat.trk] + 2'd1;
      if (i_alloc_valid) begin
        owe_wdata_r[alloc_idx] <= txn_has_wdata(i_alloc_req.txn);
        owe_rack_r[alloc_idx] <= txn_holds_line(
            i_alloc_req.txn
        ) && !txn_is_write(
            i_alloc_req.txn
        ) && i_alloc_req.port < PORT_W'(NUM_ACE);
        owe_wack_r[alloc_idx] <= txn_holds_line(
            i_alloc_req.txn
        ) && txn_is_write(
            i_alloc_req.txn
        ) && i_alloc_req.port < PORT_W'(NUM_ACE);
        cpl_seen_r[alloc_idx] <= 1'b0;
      end
    end
  end

  // Filter entries of the lines of the proof
  localparam int LINES = 2 ** LINE_TAGS_W;

  typedef logic [LINE_TAGS_W-1:0] tag_index_t;

  logic       [LINES-1:0] entry_present_r;
  sf_way_t    [LINES-1:0] entry_way_r;
  logic       [LINES-1:0] entry_poison_r;
  logic                   upd_taken;
  tag_index_t             upd_tag;
  tag_index_t             lkp_tag;
  tag_index_t             victim_tag;
  logic                   upd_in_scope;

  assign upd_taken = upd_valid && i_upd_ready;
  assign upd_tag = upd.entry.tag[LINE_TAGS_W-1:0];
  assign upd_in_scope = upd.set == '0 && upd.entry.tag[SF_TAG_W-1:LINE_TAGS_W] == '0;
  assign lkp_tag = tag_pipe_r[2][LINE_TAGS_W-1:0];
  assign victim_tag = i_lkp_rsp.victim_entry.tag[LINE_TAGS_W-1:0];

  function automatic logic entries_distinct();
    logic result;
    result = 1'b1;
    for (int a = 0; a < LINES; a++) begin
      for (int b = a + 1; b < LINES; b++) begin
        if (entry_present_r[a] && entry_present_r[b] && entry_way_r[a] == entry_way_r[b]) begin
          result = 1'b0;
        end
      end
    end
    return result;
  endfunction

  // Updates of the set in the last three cycles, which make an answer stale
  logic [2:0] upd_recent_r;
  logic       answer_fresh;

  always_ff @(posedge i_clk) begin
    if (!rst_n) upd_recent_r <= '0;
    else upd_recent_r <= {upd_recent_r[1:0], upd_taken && upd.set == '0};
  end

  assign answer_fresh = lkp_rsp_valid && !i_lkp_rsp.stale;

  // Drop a line that a fresh answer hides, then write the entry of an update and drop the
  // line it overwrites. A hidden entry has only quarantined holders or an uncorrectable
  // word, and the filter never names it again until it is written.
  always_ff @(posedge i_clk) begin
    if (rst_n && answer_fresh) begin
      for (int l = 0; l < LINES; l++) begin
        if ((!i_lkp_rsp.hit && lkp_tag == tag_index_t'(l)) ||
            (i_lkp_rsp.free_valid && entry_way_r[l] == i_lkp_rsp.free_way)) begin
          entry_present_r[l] <= 1'b0;
        end
      end
    end
    if (rst_n && upd_taken && upd.set == '0) begin
      for (int l = 0; l < LINES; l++) begin
        if (upd_in_scope && upd_tag == tag_index_t'(l)) begin
          entry_present_r[l] <= sf_entry_valid(upd.entry);
          entry_way_r[l]     <= upd.way;
          entry_poison_r[l]  <= upd.entry.poison;
        end else if (entry_way_r[l] == upd.way) begin
          entry_present_r[l] <= 1'b0;
        end
      end
    end
  end

  // Filter answer three cycles after the request, for the ways the request left open
  always_comb begin
    lkp_rsp_valid = lkp_pipe_r[2] != '0;
    lkp_rsp       = i_lkp_rsp;
    lkp_rsp.trk   = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (lkp_pipe_r[2][t]) lkp_rsp.trk = trk_t'(t);
    end
  end

  // Assumptions on the rest of the slice
  always_comb begin
    if (rst_n) begin
      // Arbiter
      if (i_alloc_valid) begin
        assume (txn_allowed(i_alloc_req.txn, i_alloc_req.port));
        assume (line_in_scope(i_alloc_req.addr[ADDR_W-1:LINE_OFS_W]));
        assume (i_alloc_req.addr[LINE_OFS_W-1:0] == '0);
        assume (alloc_mu ? can_mu_r : can_normal_r);
        assume (!(txn_is_write(
            i_alloc_req.txn
        ) && i_alloc_req.port < PORT_W'(NUM_ACE)) || i_alloc_req.slot < SLOT_W'(ACE_WR_SLOTS));
      end
      assume (!i_wdata_done_valid || owe_wdata_r[i_wdata_done_trk]);

      // Filter
      if (lkp_rsp_valid) begin
        assume (!i_lkp_rsp.free_valid || !mask_pipe_r[2][i_lkp_rsp.free_way]);
        assume (!i_lkp_rsp.victim_valid || !mask_pipe_r[2][i_lkp_rsp.victim_way]);
        assume (i_lkp_rsp.victim_entry.tag[SF_TAG_W-1:LINE_TAGS_W] == '0);
        assume (!i_lkp_rsp.victim_entry.poison);
        assume (i_lkp_rsp.no_way == (!i_lkp_rsp.free_valid && !i_lkp_rsp.victim_valid));

        // Answer from the entries of the lines of the proof. A hit and a victim need an
        // entry, but a quarantined port can hide one, so that a present line misses and
        // its way looks free. The view of a quarantined owner is also poisoned.
        if (i_lkp_rsp.hit) begin
          assume (entry_present_r[lkp_tag] && i_lkp_rsp.hit_way == entry_way_r[lkp_tag]);
          assume (i_lkp_rsp.hit_entry.tag == tag_pipe_r[2]);
          assume (!entry_poison_r[lkp_tag] || i_lkp_rsp.hit_entry.poison);
        end
        if (i_lkp_rsp.victim_valid) begin
          assume (entry_present_r[victim_tag] && !entry_poison_r[victim_tag]);
          assume (i_lkp_rsp.victim_way == entry_way_r[victim_tag]);
          assume (i_lkp_rsp.hit || victim_tag != lkp_tag);
        end
      end

      // Mark an answer stale when an update reached its set while it was in the filter,
      // and keep a poisoned way out of the free ways, as the filter's poison copy does
      if (lkp_rsp_valid && upd_recent_r != '0) assume (i_lkp_rsp.stale);
      if (answer_fresh && i_lkp_rsp.free_valid) begin
        for (int l = 0; l < LINES; l++) begin
          assume (!(entry_present_r[l] && entry_poison_r[l] &&
                    entry_way_r[l] == i_lkp_rsp.free_way));
        end
      end

      // Give no write-pending answer and no cancel when the bypass is left out
      if (!WRITE_PENDING) begin
        assume (!i_snp_rsp_valid || i_snp_rsp.wpend == '0);
        assume (i_wcancel_valid == '0);
      end

      // Snoop engine, memory and ports answer only what they were asked
      assume (!i_snp_rsp_valid || owe_snp_r[i_snp_rsp.trk]);
      assume (!i_mem_rbeat_valid || owe_rd_r[i_mem_rbeat.trk]);
      assume (!i_mem_rbeat_valid || i_mem_rbeat.last == (rd_beat_r[i_mem_rbeat.trk] == 2'd3));
      assume (!i_mem_b_valid || owe_b_r[i_mem_b.trk]);
      for (int p = 0; p < NUM_PORTS; p++) begin
        assume (!i_rdone_valid[p] || (i_rdone[p].slice == 1'(SLICE) &&
                                      owe_rdone_r[i_rdone[p].trk]));
        assume (!i_bdone_valid[p] || (i_bdone[p].slice == 1'(SLICE) &&
                                      owe_bdone_r[i_bdone[p].trk]));
      end
      for (int p = 0; p < NUM_ACE; p++) begin
        assume (!i_rack_valid[p] || (i_rack[p].slice == 1'(SLICE) && owe_rack_r[i_rack[p].trk] &&
                                     cpl_seen_r[i_rack[p].trk] && !owe_rdone_r[i_rack[p].trk]));
        assume (!i_wack_valid[p] || (i_wack[p].slice == 1'(SLICE) && owe_wack_r[i_wack[p].trk] &&
                                     cpl_seen_r[i_wack[p].trk] && !owe_bdone_r[i_wack[p].trk]));
      end
      assume ($countones(rdone_pick) == $countones(i_rdone_valid));
      assume ($countones(bdone_pick) == $countones(i_bdone_valid));
    end

    // Name only trackers that exist
    assume (!i_wdata_done_valid || in_range(i_wdata_done_trk));
    assume (!i_snp_rsp_valid || in_range(i_snp_rsp.trk));
    assume (!i_mem_rbeat_valid || in_range(i_mem_rbeat.trk));
    assume (!i_mem_b_valid || in_range(i_mem_b.trk));
    for (int p = 0; p < NUM_PORTS; p++) begin
      assume (!i_rdone_valid[p] || in_range(i_rdone[p].trk));
      assume (!i_bdone_valid[p] || in_range(i_bdone[p].trk));
    end
    for (int p = 0; p < NUM_ACE; p++) begin
      assume (!i_rack_valid[p] || in_range(i_rack[p].trk));
      assume (!i_wack_valid[p] || in_range(i_wack[p].trk));
    end
    if (!rst_n) begin
      assume (entries_distinct());
      assume (!i_alloc_valid && !i_wdata_done_valid && !i_snp_rsp_valid && !i_mem_rbeat_valid);
      assume (!i_mem_b_valid && i_rdone_valid == '0 && i_bdone_valid == '0);
      assume (i_rack_valid == '0 && i_wack_valid == '0);
    end
  end

  // Bounded answers

  // Count the cycles each outside party has left a request or an owed answer waiting.
  // A ready signal is counted while it is low, whatever the valid, so the bound never
  // conflicts with the handshake rules.
  localparam int WAITS = 14;

  logic     [WAITS-1:0]             waiting;
  logic     [WAITS-1:0]             answered;
  logic     [WAITS-1:0][WAIT_W-1:0] wait_r;
  trk_vec_t                         rack_open;
  trk_vec_t                         wack_open;

  assign rack_open = owe_rack_r & cpl_seen_r & ~owe_rdone_r;
  assign wack_open = owe_wack_r & cpl_seen_r & ~owe_bdone_r;

  always_comb begin
    waiting = {
      1'b1,
      1'b1,
      1'b1,
      1'b1,
      1'b1,
      1'b1,
      owe_wdata_r != '0,
      owe_rd_r != '0,
      owe_b_r != '0,
      owe_snp_r != '0,
      owe_rdone_r != '0,
      owe_bdone_r != '0,
      rack_open != '0,
      wack_open != '0
    };
    answered = {
      i_lkp_ready,
      i_upd_ready,
      i_snp_ready,
      i_mem_rd_ready,
      i_mem_wr_ready,
      i_cpl_ready,
      i_wdata_done_valid,
      i_mem_rbeat_valid,
      i_mem_b_valid,
      i_snp_rsp_valid,
      i_rdone_valid != '0,
      i_bdone_valid != '0,
      i_rack_valid != '0,
      i_wack_valid != '0
    };
  end

  logic [7:0] cycle_r = '0;

  always_ff @(posedge i_clk) begin
    if (rst_n && cycle_r != '1) cycle_r <= cycle_r + 1'b1;
    for (int w = 0; w < WAITS; w++) begin
      if (!rst_n || !waiting[w] || answered[w]) wait_r[w] <= '0;
      else wait_r[w] <= wait_r[w] + 1'b1;
    end
  end

  always_comb begin
    if (BOUNDED && rst_n) begin
      for (int w = 0; w < WAITS; w++) assume (int'(wait_r[w]) < ANSWER_LIMIT);

      // Allocate only in the first cycles after reset, so the proof depth covers every tracker
      if (ALLOC_CYCLES != 0 && int'(cycle_r) >= ALLOC_CYCLES) assume (!i_alloc_valid);

      // No replay by the filter's own stale or corrected answers, no write-pending answer
      // and no cancelled write, which would each wait on a request outside this harness
      if (lkp_rsp_valid) assume (!i_lkp_rsp.stale && !i_lkp_rsp.ecc_corrected);

      // Offer a way to every lookup, and answer exactly from the entries, because no port
      // is quarantined. A degraded set can still lose the entry of the line looked up.
      if (lkp_rsp_valid) begin
        assume (i_lkp_rsp.free_valid || i_lkp_rsp.victim_valid);
        assume (i_lkp_rsp.degraded || i_lkp_rsp.hit == entry_present_r[lkp_tag]);
        assume (!i_lkp_rsp.hit || i_lkp_rsp.hit_entry.poison == entry_poison_r[lkp_tag]);
        for (int l = 0; l < LINES; l++) begin
          assume (!(i_lkp_rsp.free_valid && entry_present_r[l] &&
                    entry_way_r[l] == i_lkp_rsp.free_way));
        end
      end
      if (i_snp_rsp_valid) assume (i_snp_rsp.wpend == '0);
      assume (i_wcancel_valid == '0);
    end
  end

  // Tracker state through the hierarchy
  trk_vec_t                  valid;
  trk_vec_t                  holds;
  trk_vec_t                  holds_flag;
  trk_vec_t                  wait_pred;
  trk_vec_t                  tail;
  trk_vec_t                  alt;
  trk_vec_t                  alt_tail;
  trk_vec_t                  evict;
  trk_vec_t                  mu;
  trk_vec_t                  lock;
  trk_vec_t                  fresh;
  trk_vec_t                  lkp_busy;
  trk_vec_t                  lkp_pending;
  trk_vec_t                  snp_busy;
  trk_vec_t                  rd_busy;
  trk_vec_t                  wr_busy;
  trk_vec_t                  upd_busy;
  trk_vec_t                  need_upd;
  trk_vec_t                  upd_alt;
  trk_vec_t                  upd_poison;
  trk_vec_t                  need_snp;
  trk_vec_t                  need_rd;
  trk_vec_t                  need_wr;
  trk_vec_t                  io_open;
  trk_t       [TRACKERS-1:0] pred;
  line_addr_t [TRACKERS-1:0] line;
  line_addr_t [TRACKERS-1:0] alt_line;
  sf_way_t    [TRACKERS-1:0] lock_way;

  for (genvar t = 0; t < TRACKERS; t++) begin : g_state
    assign valid[t] = u_trk.st[t].valid;
    assign holds[t] = u_trk.st[t].valid && u_trk.st[t].holds;
    assign holds_flag[t] = u_trk.st[t].holds;
    assign wait_pred[t] = u_trk.st[t].wait_pred;
    assign tail[t] = u_trk.st[t].tail;
    assign alt[t] = u_trk.st[t].alt_valid;
    assign alt_tail[t] = u_trk.st[t].alt_tail;
    assign evict[t] = u_trk.st[t].is_evict;
    assign mu[t] = u_trk.st[t].is_mu;
    assign lock[t] = u_trk.st[t].valid && u_trk.st[t].lock;
    assign pred[t] = u_trk.g_entry[t].u_entry.pred_r;
    assign lkp_busy[t] = u_trk.g_entry[t].u_entry.lkp_busy_r;
    assign lkp_pending[t] = u_trk.g_entry[t].u_entry.lkp_pending_r;
    assign snp_busy[t] = u_trk.g_entry[t].u_entry.u_queue.snp_busy_r;
    assign rd_busy[t] = u_trk.g_entry[t].u_entry.u_queue.rd_busy_r;
    assign wr_busy[t] = u_trk.g_entry[t].u_entry.u_queue.wr_busy_r;
    assign upd_busy[t] = u_trk.g_entry[t].u_entry.u_queue.upd_busy_r;
    assign need_upd[t] = u_trk.g_entry[t].u_entry.u_queue.upd_r.need;
    assign upd_alt[t] = u_trk.g_entry[t].u_entry.u_queue.upd_alt_r;
    assign upd_poison[t] = u_trk.g_entry[t].u_entry.u_queue.upd_r.poison;
    assign need_snp[t] = u_trk.g_entry[t].u_entry.u_queue.need_snp_r;
    assign need_rd[t] = u_trk.g_entry[t].u_entry.u_queue.need_rd_r;
    assign need_wr[t] = u_trk.g_entry[t].u_entry.u_queue.need_wr_r;
    assign io_open[t] = need_snp[t] || snp_busy[t] || need_rd[t] || rd_busy[t] || need_wr[t] ||
        wr_busy[t] || need_upd[t] || upd_busy[t];
    assign line[t] = u_trk.st[t].line;
    assign alt_line[t] = u_trk.st[t].alt_line;
    assign lock_way[t] = u_trk.st[t].lock_way;
  end
  assign fresh = u_trk.alloc_sel | u_trk.evict_sel;

  function automatic logic member(int k, line_addr_t query);
    return valid[k] && (line[k] == query || (alt[k] && alt_line[k] == query));
  endfunction

  function automatic logic share(int i, int j);
    return member(i, line[j]) || (alt[j] && member(i, alt_line[j]));
  endfunction

  // Allocation order of the live trackers, older_r[i][j] when i came before j
  logic [TRACKERS-1:0][TRACKERS-1:0] older_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < TRACKERS; j++) begin
      if (fresh[j]) begin
        for (int i = 0; i < TRACKERS; i++) begin
          older_r[i][j] <= i != j && valid[i];
          older_r[j][i] <= 1'b0;
        end
      end
    end
  end

  function automatic logic youngest(int k, line_addr_t query);
    logic result;
    result = member(k, query);
    for (int j = 0; j < TRACKERS; j++) begin
      if (j != k && member(j, query) && older_r[k][j]) result = 1'b0;
    end
    return result;
  endfunction

  function automatic logic older_holder(int k);
    logic result;
    result = 1'b0;
    for (int i = 0; i < TRACKERS; i++) begin
      if (i != k && holds[i] && older_r[i][k] && share(i, k)) result = 1'b1;
    end
    return result;
  endfunction

  // Chain invariants

  // The tail of a line is the tracker that a new tracker of the line links behind
  function automatic logic tail_of(int k, line_addr_t query);
    return (valid[k] && tail[k] && line[k] == query) ||
        (alt[k] && alt_tail[k] && alt_line[k] == query);
  endfunction

  function automatic logic has_successor(int k, line_addr_t query);
    logic result;
    result = 1'b0;
    for (int j = 0; j < TRACKERS; j++) begin
      if (j != k && wait_pred[j] && int'(pred[j]) == k && line[j] == query) result = 1'b1;
    end
    return result;
  endfunction

  function automatic logic tail_holds(line_addr_t query);
    logic result;
    result = 1'b0;
    for (int k = 0; k < TRACKERS; k++) begin
      if (holds[k] && tail_of(k, query)) result = 1'b1;
    end
    return result;
  endfunction

  trk_t upd_trk;

  assign upd_trk = u_trk.u_issue.upd_trk_r;

  function automatic int port_count(int port);
    int count;
    count = 0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (valid[t] && !evict[t] && !mu[t] && int'(u_trk.st[t].port) == port) count++;
    end
    return count;
  endfunction

  function automatic tag_index_t tag_of(line_addr_t query);
    return query[LINE_TAGS_W+SF_SET_W:SF_SET_W+1];
  endfunction

  // A staged lookup belongs to a live tracker and carries its request
  function automatic logic stage_ok(lkp_info_t stage);
    trk_state_t entry;
    entry = u_trk.st[stage.trk];
    return !stage.valid || (in_range(
        stage.trk
    ) && entry.valid && stage.line == entry.line && stage.txn == entry.txn &&
        stage.port == entry.port && stage.excl == entry.excl && stage.full_line == entry.full_line);
  endfunction

  function automatic logic victim_stage_ok(victim_t stage);
    trk_state_t entry;
    entry = u_trk.st[stage.trk];
    return !stage.valid || (in_range(
        stage.trk
    ) && entry.valid && stage.line == entry.line && stage.txn == entry.txn &&
        stage.port == entry.port && stage.excl == entry.excl);
  endfunction

  // Lookups in flight, from the pick to the victim compare
  localparam int STAGES = 7;

  logic [STAGES-1:0] stage_valid;
  trk_t [STAGES-1:0] stage_trk;

  assign stage_valid = {
    u_trk.u_lookup.pick_r.valid,
    u_trk.u_lookup.lkp_r.valid,
    u_trk.u_lookup.a1_r.valid,
    u_trk.u_lookup.a2_r.valid,
    u_trk.u_lookup.a3_r.valid,
    u_trk.u_decide.v1_r.valid,
    u_trk.u_decide.v2_r.valid
  };
  assign stage_trk = {
    u_trk.u_lookup.pick_r.trk,
    u_trk.u_lookup.lkp_r.trk,
    u_trk.u_lookup.a1_r.trk,
    u_trk.u_lookup.a2_r.trk,
    u_trk.u_lookup.a3_r.trk,
    u_trk.u_decide.v1_r.trk,
    u_trk.u_decide.v2_r.trk
  };

  // Lookup decision registered for the entry that applies it in this cycle, one copy per
  // group of entries as in the tracker
  localparam int GROUPS = (TRACKERS + (1 << CMD_GROUP_W) - 1) >> CMD_GROUP_W;
  localparam int STAGE_V1 = 1;

  logic     decision_valid;
  trk_cmd_t decision;
  logic     decision_snoop;

  // Lowest and highest free trackers, searched over the valid flags
  trk_vec_t free_lowest;
  trk_vec_t free_highest;

  always_comb begin
    free_lowest  = '0;
    free_highest = '0;
    for (int t = TRACKERS - 1; t >= 0; t--) begin
      if (!valid[t]) free_lowest = pick(1'b1, trk_t'(t));
    end
    for (int t = 0; t < TRACKERS; t++) begin
      if (!valid[t]) free_highest = pick(1'b1, trk_t'(t));
    end
  end

  always_comb begin
    decision_valid = u_trk.u_fanout.lkp_cmd_valid_r != '0;
    decision = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (u_trk.u_fanout.lkp_cmd_valid_r[g]) decision = u_trk.u_fanout.lkp_cmd_r[g];
    end
    decision_snoop = decision_valid && decision.snoop && decision.snoop_direct;
  end

  always_comb begin
    if (rst_n && INVARIANTS) begin
      // Check that each lookup in flight belongs to a live tracker that waits for it
      assert (stage_ok(u_trk.u_lookup.pick_r));
      assert (stage_ok(u_trk.u_lookup.lkp_r));
      assert (stage_ok(u_trk.u_lookup.a1_r));
      assert (stage_ok(u_trk.u_lookup.a2_r));
      assert (stage_ok(u_trk.u_lookup.a3_r));
      assert (victim_stage_ok(u_trk.u_decide.v1_r));
      assert (victim_stage_ok(u_trk.u_decide.v2_r));
      for (int s = 0; s < STAGES; s++) begin
        if (stage_valid[s]) begin
          assert (lkp_busy[stage_trk[s]]);
        end
        for (int r = s + 1; r < STAGES; r++) begin
          assert (!(stage_valid[s] && stage_valid[r] && stage_trk[s] == stage_trk[r]));
        end
      end

      // Check that a registered decision ends the lookup of a live tracker, which has no other
      // lookup in flight, and that only a miss held for its victim check sits in the first
      // victim stage
      assert ($countones(u_trk.u_fanout.lkp_cmd_valid_r) <= 1);
      assert (u_trk.u_decide.v1_r.valid == (decision_valid && decision.hold));
      if (decision_valid) begin
        assert (in_range(decision.trk) && u_trk.lkp_apply == pick(1'b1, decision.trk));
        assert (holds[decision.trk] && lkp_busy[decision.trk] && !wait_pred[decision.trk]);
        assert (!u_trk.st[decision.trk].bypass);
        assert ($countones({decision.replay, decision.lkp_done, decision.hold}) == 1);
        assert (!decision.handover && !decision.reinstall && !decision.snp_done);
        assert (!decision.hold || u_trk.u_decide.v1_r.trk == decision.trk);
        for (int s = 0; s < STAGES; s++) begin
          if (s != STAGE_V1) assert (!(stage_valid[s] && stage_trk[s] == decision.trk));
        end
      end

      // Check that the bypass stays idle when it is left out
      if (!WRITE_PENDING) begin
        assert (!u_trk.u_snoop.bs_valid_r && u_trk.u_snoop.take_r == '0);
        assert (!u_trk.u_snoop.bydone_valid_r);
      end

      // Check the tracker counts behind the allocation checks
      assert (int'(u_trk.u_alloc.free_cnt_r) == TRACKERS - $countones(valid));
      assert (int'(u_trk.u_alloc.evict_cnt_r) == $countones(evict));
      assert (int'(u_trk.u_alloc.mu_cnt_r) == $countones(mu));
      for (int p = 0; p < NUM_PORTS; p++) assert (int'(u_trk.u_alloc.port_cnt_r[p]) == port_count(p));
      assert (!i_alloc_valid || valid != '1);

      // Check the registered free picks against the valid flags, the lowest free tracker
      // for a request and the highest for an eviction
      assert (u_trk.alloc_onehot == free_lowest);
      assert (valid == '1 || u_trk.alloc_onehot == pick(1'b1, alloc_idx));
      assert (u_trk.evict_onehot == (i_alloc_valid ? free_highest & ~free_lowest : free_highest));
      assert (u_trk.u_cam.lowest_r[TRACKERS-1:0] == free_lowest);
      assert (u_trk.u_cam.highest_r[TRACKERS-1:0] == free_highest);
      assert (u_trk.u_cam.lowest_r >> TRACKERS == '0 && u_trk.u_cam.highest_r >> TRACKERS == '0);

      // Check that each queued request belongs to a live tracker that waits for it
      // A snoop sent straight from the decision is queued in the cycle its entry applies it
      if (snp_valid) begin
        assert (in_range(snp.trk) && valid[snp.trk] && !owe_snp_r[snp.trk]);
        assert (snp_busy[snp.trk] || (decision_snoop && decision.trk == snp.trk));
      end
      if (mem_wr_valid) begin
        assert (in_range(mem_wr.trk) && valid[mem_wr.trk] && wr_busy[mem_wr.trk] &&
                !owe_b_r[mem_wr.trk]);
      end
      if (upd_valid) begin
        assert (in_range(upd_trk) && valid[upd_trk] && upd_busy[upd_trk]);
        assert (upd_in_scope && upd.set == '0);
        assert (upd_tag == tag_of(
            line[upd_trk]
        ) || (alt[upd_trk] && upd_tag == tag_of(
            alt_line[upd_trk]
        )));
      end

      for (int i = 0; i < TRACKERS; i++) begin
        // Check that every live tracker is a request of the proof or an eviction
        assert (!valid[i] || line_in_scope(line[i]));
        assert (!valid[i] || evict[i] || txn_allowed(u_trk.st[i].txn, u_trk.st[i].port));
        assert (!alt[i] || (evict[i] && line_in_scope(alt_line[i]) && alt_line[i] != line[i]));
        assert (!older_r[i][i] || !valid[i]);

        // Check the flags that only a holder carries
        assert (!holds_flag[i] || valid[i]);
        assert (!tail[i] || valid[i]);
        assert (!wait_pred[i] || (holds_flag[i] && !evict[i]));
        assert (!(valid[i] && (lkp_busy[i] || lkp_pending[i])) || holds[i]);
        assert (!(valid[i] && io_open[i]) || holds[i]);
        assert (!(valid[i] && u_trk.st[i].wpend_wait != '0) || holds[i]);

        // Check that a waiting tracker has started nothing but a bypassing write
        assert (!wait_pred[i] || !(lock[i] || need_upd[i] || upd_busy[i] || need_snp[i] ||
                                   snp_busy[i] || need_rd[i] || rd_busy[i]));
        assert (!(wait_pred[i] && (need_wr[i] || wr_busy[i])) || u_trk.st[i].bypass);

        // Check that the steps of one tracker do not overlap
        assert (!(need_snp[i] && snp_busy[i]));
        assert (!(need_wr[i] && wr_busy[i]));
        assert (!(valid[i] && !u_trk.st[i].bypass && (lkp_busy[i] || lkp_pending[i]) &&
                  (need_snp[i] || snp_busy[i] || need_wr[i] || wr_busy[i])));
        assert (!(valid[i] && (need_snp[i] || snp_busy[i]) && (need_wr[i] || wr_busy[i])));

        // Check that every answer owed to a tracker is one it waits for
        assert (!owe_snp_r[i] || (valid[i] && snp_busy[i]));
        assert (!owe_b_r[i] || (valid[i] && wr_busy[i]));

        // Check that no tracker bypasses when the bypass is left out
        if (!WRITE_PENDING) begin
          assert (!(valid[i] && (u_trk.st[i].bypass || u_trk.st[i].wpend_wait != '0)));
          assert (!u_trk.st[i].bydone);
        end

        // Check that an eviction writes only poisoned entries, and that the line a hand-over
        // left behind is poisoned in the filter or not there while the tracker holds it
        assert (!(valid[i] && upd_alt[i]) || alt[i]);
        assert (!(evict[i] && (need_upd[i] || upd_busy[i])) || upd_poison[i]);
        assert (!(evict[i] && upd_valid && int'(upd_trk) == i) || upd.entry.poison);
        if (alt[i] && holds[i]) begin
          assert (!entry_present_r[tag_of(alt_line[i])] || entry_poison_r[tag_of(alt_line[i])]);
        end

        // Check that a waiting tracker points at an older live member of its line
        if (wait_pred[i]) begin
          assert (in_range(pred[i]) && int'(pred[i]) != i);
          assert (member(int'(pred[i]), line[i]));
          assert (older_r[pred[i]][i]);
          assert (!tail_of(int'(pred[i]), line[i]));
        end

        // Check that every holder but the tail of a line has a successor there
        if (holds[i]) begin
          assert (tail_of(i, line[i]) || has_successor(i, line[i]));
          assert (!alt[i] || tail_of(i, alt_line[i]) || has_successor(i, alt_line[i]));
          assert (tail_holds(line[i]));
          assert (!alt[i] || tail_holds(alt_line[i]));
        end

        for (int j = 0; j < TRACKERS; j++) begin
          if (i != j) begin
            // Check one successor per line and one holding tail per line
            assert (!(wait_pred[i] && wait_pred[j] && pred[i] == pred[j] && line[i] == line[j]));
            if (holds[i] && holds[j]) begin
              assert (!(tail_of(i, line[i]) && tail_of(j, line[i])));
              assert (!(alt[i] && tail_of(i, alt_line[i]) && tail_of(j, alt_line[i])));
            end

            // Check that allocation order is a strict order among live trackers
            if (valid[i] && valid[j]) begin
              assert (!(older_r[i][j] && older_r[j][i]));

              // Only a request and an eviction allocated together are unordered, and they
              // never share a line
              if (!older_r[i][j] && !older_r[j][i]) assert (evict[i] != evict[j] && !share(i, j));
              for (int k = 0; k < TRACKERS; k++) begin
                if (valid[k] && older_r[i][j] && older_r[j][k]) assert (older_r[i][k]);
              end
            end

            // Check that a holding tail of a line is its youngest member
            if (holds[i] && tail_of(i, line[i]) && member(j, line[i])) assert (older_r[j][i]);
            if (holds[i] && alt[i] && tail_of(i, alt_line[i]) && member(j, alt_line[i])) begin
              assert (older_r[j][i]);
            end
          end
        end
      end
    end
  end

  // Previous cycle, for the release check
  trk_vec_t holds_prev_r;
  trk_vec_t head_prev_r;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < TRACKERS; t++) begin
      holds_prev_r[t] <= rst_n && holds[t];
      head_prev_r[t]  <= !wait_pred[t] && !older_holder(t);
    end
  end

  // Cycles since allocation, so a tracker granted retirement in cycle a + n has age n
  logic [TRACKERS-1:0][AGE_W-1:0] age_r;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < TRACKERS; t++) begin
      if (!rst_n) age_r[t] <= '0;
      else if (fresh[t]) age_r[t] <= AGE_W'(1);
      else if (valid[t] && age_r[t] != '1) age_r[t] <= age_r[t] + 1'b1;
    end
  end

  // Retirement invariants
  trk_vec_t wait_rdone;
  trk_vec_t wait_bdone;
  trk_vec_t wait_rack;
  trk_vec_t wait_wack;
  trk_vec_t wdata_open;
  trk_vec_t done;
  trk_vec_t cpl_open;
  trk_vec_t cpl_queued;
  trk_vec_t stage_of;

  for (genvar t = 0; t < TRACKERS; t++) begin : g_retire_state
    assign wait_rdone[t] = u_trk.g_entry[t].u_entry.u_queue.wait_rdone_r;
    assign wait_bdone[t] = u_trk.g_entry[t].u_entry.u_queue.wait_bdone_r;
    assign wait_rack[t] = u_trk.g_entry[t].u_entry.u_queue.wait_rack_r;
    assign wait_wack[t] = u_trk.g_entry[t].u_entry.u_queue.wait_wack_r;
    assign wdata_open[t] = txn_has_wdata(u_trk.st[t].txn) && !u_trk.g_entry[t].u_entry.u_queue.wdata_ok_r;
    assign done[t] = u_trk.g_entry[t].u_entry.done_r;
    assign cpl_open[t] = u_trk.g_entry[t].u_entry.u_queue.cpl_pending_r ||
        u_trk.g_entry[t].u_entry.u_queue.cpl_on_data_r;
  end

  always_comb begin
    cpl_queued = pick(cpl_valid, cpl.trk);
    stage_of   = pick(decision_valid, decision.trk);
    for (int s = 0; s < STAGES; s++) stage_of = stage_of | pick(stage_valid[s], stage_trk[s]);
  end

  always_comb begin
    if (rst_n && BOUNDED && INVARIANTS) begin
      for (int t = 0; t < TRACKERS; t++) begin
        // Check that every answer owed is owed to a live tracker that waits for it
        assert (!owe_rd_r[t] || (valid[t] && rd_busy[t]));
        assert (!owe_rdone_r[t] || (valid[t] && wait_rdone[t] && cpl_seen_r[t]));
        assert (!owe_bdone_r[t] || (valid[t] && wait_bdone[t] && cpl_seen_r[t]));
        assert (!owe_wdata_r[t] || (valid[t] && wdata_open[t]));
        assert (owe_rack_r[t] == (valid[t] && wait_rack[t]));
        assert (owe_wack_r[t] == (valid[t] && wait_wack[t]));

        // Check that a free tracker has no fault event waiting and no completion or read queued
        assert (valid[t] || !u_trk.flt_busy[t]);
        assert (valid[t] || !cpl_queued[t]);
        assert (valid[t] || !(mem_rd_valid && int'(mem_rd.trk) == t));

        // Check that every wait of a live tracker has its request queued or its answer owed
        if (valid[t]) begin
          assert (!lkp_busy[t] || stage_of[t]);
          assert (!rd_busy[t] || owe_rd_r[t] || (mem_rd_valid && int'(mem_rd.trk) == t));
          assert (!wr_busy[t] || owe_b_r[t] || (mem_wr_valid && int'(mem_wr.trk) == t));
          assert (!snp_busy[t] || owe_snp_r[t] || (snp_valid && int'(snp.trk) == t) ||
                  (u_trk.u_snoop.s1_valid_r && int'(u_trk.u_snoop.s1_r.trk) == t));
          assert (!upd_busy[t] || (upd_valid && int'(upd_trk) == t));
          assert (!wait_rdone[t] || owe_rdone_r[t] || cpl_queued[t]);
          assert (!wait_bdone[t] || owe_bdone_r[t] || cpl_queued[t]);
          assert (!wdata_open[t] || owe_wdata_r[t]);

          // A tracker whose completion is over has had it taken, so its RACK or WACK can come
          if ((wait_rack[t] || wait_wack[t]) && done[t] && !cpl_open[t] && !wait_rdone[t] &&
              !wait_bdone[t]) begin
            assert (cpl_seen_r[t]);
          end
        end

        // Check that the age of a request counts from an allocation in the first cycles, and
        // that of an eviction from a cycle after reset
        if (ALLOC_CYCLES != 0 && valid[t] && !evict[t]) begin
          assert (int'(age_r[t]) <= int'(cycle_r) &&
                  int'(age_r[t]) + ALLOC_CYCLES - 1 >= int'(cycle_r));
        end
        if (valid[t] && evict[t]) assert (int'(age_r[t]) <= int'(cycle_r));
        if (valid[t]) assert (age_r[t] != '0);

        // Check that a request has passed its first decision before it starts any other step.
        // The decision comes 4 cycles after the allocation at the earliest, and its entry
        // shows it 2 cycles later.
        if (valid[t] && !evict[t] && (done[t] || lock[t] || io_open[t] || cpl_open[t] ||
                                      wait_rdone[t] || wait_bdone[t] || !holds[t])) begin
          assert (int'(age_r[t]) >= 6);
        end
      end
    end
  end

  // Properties
  line_addr_t alloc_line;
  logic       victim_take;
  line_addr_t victim_line;
  sf_way_t    victim_way;

  assign alloc_line = i_alloc_req.addr[ADDR_W-1:LINE_OFS_W];
  assign victim_take = u_trk.evict_go ||
      (u_trk.cmd_valid[CMD_VICTIM] && u_trk.cmd[CMD_VICTIM].handover);
  assign victim_line = u_trk.evict_info.line;
  assign victim_way = u_trk.u_decide.v2_r.way;

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      for (int i = 0; i < TRACKERS; i++) begin
        for (int j = 0; j < TRACKERS; j++) begin
          if (i != j) begin
            // Two trackers of one line are never both past their chain position
            if (i < j) begin
              assert (!(holds[i] && !wait_pred[i] && holds[j] && !wait_pred[j] && share(i, j)));
            end

            // Two trackers never lock one way
            if (i < j) begin
              assert (!(lock[i] && lock[j] && lock_way[i] == lock_way[j] &&
                        line_set(line[i]) == line_set(line[j])));
            end

            // A tracker behind a holder of its line holds it and waits
            assert (!(valid[j] && holds[i] && older_r[i][j] && share(
                i, j
            )) || (holds[j] && wait_pred[j]));
          end
        end

        // A line is released only by the tracker at the head of its chain
        assert (!(holds_prev_r[i] && !holds[i] && !fresh[i]) || head_prev_r[i]);

        // A new tracker links behind the youngest tracker of its line, when that one holds it
        if (i_alloc_valid) begin
          assert (u_trk.alloc_pred[i] == (holds[i] && youngest(i, alloc_line)));
        end

        // A way is replaced only when no tracker of its line is active and no lock is on it
        if (victim_take) begin
          assert (!(valid[i] && line[i] == victim_line));
          assert (!(alt[i] && (holds[i] || CHECK_RELEASED_ALT) && alt_line[i] == victim_line));
          assert (!(lock[i] && line_set(
              line[i]
          ) == line_set(
              victim_line
          ) && lock_way[i] == victim_way));
        end

        // Every tracker retires within the bound
        if (BOUNDED && valid[i]) begin
          assert (int'(age_r[i]) <= RETIRE_LIMIT);
        end
      end
      if (victim_take) begin
        assert (!(i_alloc_valid && alloc_line == victim_line));
      end
      assert (entries_distinct());

      // Reach each case the properties speak of
      cover (i_alloc_valid && u_trk.alloc_pred != '0);
      cover (victim_take && u_trk.evict_go);
      cover ((holds_prev_r & ~holds & ~fresh) != '0);
      cover ((holds & ~wait_pred & ~head_prev_r & holds_prev_r) != '0);
      cover (u_trk.bypass_start != '0);
    end
  end
endmodule
