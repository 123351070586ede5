// Snoop filter slice

module zci_sf
  import zci_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_init_done,
    input  logic        i_lkp_valid,
    input  sf_lkp_req_t i_lkp,
    output logic        o_lkp_ready,
    output logic        o_lkp_rsp_valid,
    output sf_lkp_rsp_t o_lkp_rsp,
    input  logic        i_upd_valid,
    input  sf_upd_t     i_upd,
    output logic        o_upd_ready
);

  // Way RAM word: [27:0] sf_entry_t, [34:28] check bits, [38:35] zero.
  // Side RAM word: [14:0] pseudo-LRU tree, [15] degraded, [31:16] poison copy of each way.
  localparam int PAD_W = SF_MACRO_W - SF_CODE_W;
  localparam int SIDE_W = SF_LRU_W + 1 + SF_WAYS;
  localparam int SIDE_DEGRADED = SF_LRU_W;
  localparam int SIDE_POISON = SF_LRU_W + 1;

  // Find the lowest way set in a mask
  function automatic sf_way_t lowest_way(logic [SF_WAYS-1:0] mask);
    sf_way_t way;
    way = '0;
    for (int w = SF_WAYS - 1; w >= 0; w--) begin
      if (mask[w]) way = sf_way_t'(w);
    end
    return way;
  endfunction

  // Run the init engine
  logic    init_done_r;
  sf_set_t init_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_set_r  <= '0;
    end else if (!init_done_r) begin
      init_set_r  <= init_set_r + sf_set_t'(1);
      init_done_r <= init_set_r == sf_set_t'(SF_SETS - 1);
    end
  end

  assign o_init_done = init_done_r;

  // Register one update
  logic      upd_valid_r;
  sf_upd_t   upd_r;
  logic      upd_valid_nxt;
  sf_upd_t   upd_nxt;
  logic      upd_hold;
  logic      upd_accept;

  // Hold the repair write (scrub and degraded flag)
  logic      rep_valid_r;
  sf_set_t   rep_set_r;
  sf_way_t   rep_way_r;
  sf_entry_t rep_entry_r;
  logic      rep_scrub_r;
  logic      rep_degraded_r;
  logic      rep_valid_nxt;
  sf_way_t   rep_way_nxt;
  logic      rep_scrub_nxt;
  logic      rep_degraded_nxt;

  // A repair takes the RAMs ahead of a registered update, which then waits one cycle in upd_r.
  assign upd_hold      = upd_valid_r && rep_valid_r;
  assign o_upd_ready   = init_done_r && !upd_hold;
  assign upd_accept    = i_upd_valid && o_upd_ready;
  assign upd_valid_nxt = upd_hold || upd_accept;
  assign upd_nxt       = upd_hold ? upd_r : i_upd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= 1'b0;
    end else begin
      upd_valid_r <= upd_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    upd_r <= upd_nxt;
  end

  // Pick the array write of this cycle
  logic                       wr_init;
  logic                       wr_rep;
  logic                       wr_upd;
  logic                       wr_any;
  sf_set_t                    wr_set;
  sf_entry_t                  wr_entry;
  logic      [  SF_ECC_W-1:0] wr_check;
  logic      [SF_MACRO_W-1:0] wr_word;

  assign wr_init  = !init_done_r;
  assign wr_rep   = init_done_r && rep_valid_r;
  assign wr_upd   = init_done_r && upd_valid_r && !rep_valid_r;
  assign wr_any   = wr_init || wr_rep || wr_upd;
  assign wr_set   = wr_init ? init_set_r : (wr_rep ? rep_set_r : upd_r.set);
  assign wr_entry = wr_rep ? rep_entry_r : (wr_upd ? upd_r.entry : '0);

  zci_sf_ecc_enc u_enc (
      .i_entry(wr_entry),
      .o_check(wr_check)
  );

  assign wr_word = {PAD_W'(0), wr_check, wr_entry};

  // Accept a lookup in a cycle with no array write
  logic    lkp_accept;
  sf_set_t lkp_set;
  sf_tag_t lkp_tag;
  sf_set_t ram_addr;

  assign o_lkp_ready = init_done_r && !rep_valid_r && !upd_valid_r;
  assign lkp_accept  = i_lkp_valid && o_lkp_ready;
  assign lkp_set     = i_lkp.line[SF_SET_W:1];
  assign lkp_tag     = i_lkp.line[LINE_ADDR_W-1-:SF_TAG_W];
  assign ram_addr    = wr_any ? wr_set : lkp_set;

  // Read and check every way
  logic      [   SF_WAYS-1:0] way_we;
  logic      [SF_MACRO_W-1:0] way_rdata  [SF_WAYS];
  sf_entry_t                  chk_entry  [SF_WAYS];
  logic      [   SF_WAYS-1:0] chk_corr;
  logic      [   SF_WAYS-1:0] chk_uncorr;

  for (genvar w = 0; w < SF_WAYS; w++) begin : g_way
    assign way_we[w] = wr_init
                     || (wr_rep && rep_scrub_r && (rep_way_r == sf_way_t'(w)))
                     || (wr_upd && (upd_r.way == sf_way_t'(w)));

    zci_ram_1p #(
        .DEPTH(SF_SETS),
        .WIDTH(SF_MACRO_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (way_we[w] || lkp_accept),
        .i_we   (way_we[w]),
        .i_addr (ram_addr),
        .i_wdata(wr_word),
        .o_rdata(way_rdata[w])
    );

    zci_sf_ecc_dec u_dec (
        .i_code         (way_rdata[w][SF_CODE_W-1:0]),
        .o_entry        (chk_entry[w]),
        .o_corrected    (chk_corr[w]),
        .o_uncorrectable(chk_uncorr[w])
    );
  end

  // Write the side RAM
  logic                side_wen;
  logic [  SIDE_W-1:0] side_wdata;
  logic [  SIDE_W-1:0] side_wmask;
  logic [  SIDE_W-1:0] side_rdata;
  logic [SF_LRU_W-1:0] touch_tree;
  logic [SF_LRU_W-1:0] touch_mask;

  assign side_wen = wr_init || (wr_rep && rep_degraded_r) || wr_upd;

  // Mask each write to the bits it owns
  always_comb begin
    side_wdata = '0;
    side_wmask = '0;
    if (wr_init) begin
      side_wmask = '1;
    end else if (wr_rep) begin
      side_wdata[SIDE_DEGRADED] = 1'b1;
      side_wmask[SIDE_DEGRADED] = 1'b1;
    end else begin
      side_wdata[SIDE_POISON+int'(upd_r.way)] = upd_r.entry.poison;
      side_wmask[SIDE_POISON+int'(upd_r.way)] = 1'b1;
      if (upd_r.touch) begin
        side_wdata[SF_LRU_W-1:0] = touch_tree;
        side_wmask[SF_LRU_W-1:0] = touch_mask;
      end
    end
  end

  zci_ram_1r1w #(
      .DEPTH(SF_SETS),
      .WIDTH(SIDE_W)
  ) u_side (
      .i_clk  (i_clk),
      .i_ren  (lkp_accept),
      .i_raddr(lkp_set),
      .o_rdata(side_rdata),
      .i_wen  (side_wen),
      .i_waddr(wr_set),
      .i_wdata(side_wdata),
      .i_wmask(side_wmask)
  );

  // Stage the lookup
  logic                  s1_valid_r;
  trk_t                  s1_trk_r;
  sf_set_t               s1_set_r;
  sf_tag_t               s1_tag_r;
  logic    [SF_WAYS-1:0] s1_lock_r;
  logic    [SF_WAYS-1:0] chk_live;
  logic    [SF_WAYS-1:0] chk_match;
  logic                  s1_stale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= lkp_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_trk_r  <= i_lkp.trk;
    s1_set_r  <= lkp_set;
    s1_tag_r  <= lkp_tag;
    s1_lock_r <= i_lkp.lock_mask;
  end

  // Compare tags
  for (genvar w = 0; w < SF_WAYS; w++) begin : g_cmp
    assign chk_live[w]  = sf_entry_valid(chk_entry[w]);
    assign chk_match[w] = chk_live[w] && !chk_uncorr[w] && (chk_entry[w].tag == s1_tag_r);
  end

  // Register per-way flags
  logic                    s2_valid_r;
  trk_t                    s2_trk_r;
  sf_set_t                 s2_set_r;
  logic      [SF_WAYS-1:0] s2_lock_r;
  sf_entry_t               s2_entry_r  [SF_WAYS];
  logic      [SF_WAYS-1:0] s2_live_r;
  logic      [SF_WAYS-1:0] s2_match_r;
  logic      [SF_WAYS-1:0] s2_corr_r;
  logic      [SF_WAYS-1:0] s2_uncorr_r;
  logic      [ SIDE_W-1:0] s2_side_r;
  logic                    s2_stale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_trk_r    <= s1_trk_r;
    s2_set_r    <= s1_set_r;
    s2_lock_r   <= s1_lock_r;
    s2_entry_r  <= chk_entry;
    s2_live_r   <= chk_live;
    s2_match_r  <= chk_match;
    s2_corr_r   <= chk_corr;
    s2_uncorr_r <= chk_uncorr;
    s2_side_r   <= side_rdata;
  end

  // Mark a lookup stale for every update to its set taken from its acceptance
  // to the cycle before its response, because those are written after its read.
  always_ff @(posedge i_clk) begin
    s1_stale_r <= upd_accept && (i_upd.set == lkp_set);
    s2_stale_r <= s1_stale_r || (upd_accept && (i_upd.set == s1_set_r));
  end

  // Choose hit, free and victim ways
  logic    [SF_WAYS-1:0] poison_copy;
  logic    [SF_WAYS-1:0] way_empty;
  logic    [SF_WAYS-1:0] way_free;
  logic    [SF_WAYS-1:0] way_eligible;
  logic                  side_degraded;
  logic                  plru_valid;
  sf_way_t               plru_way;
  sf_way_t               hit_way;
  sf_way_t               free_way;
  logic                  any_corr;
  logic                  any_uncorr;
  logic                  late_update;

  assign poison_copy   = s2_side_r[SIDE_POISON+:SF_WAYS];
  assign side_degraded = s2_side_r[SIDE_DEGRADED];

  // A way with an uncorrectable word is offered as free, because its line is
  // rebuilt through the degraded set, unless its poison copy says it held poison.
  for (genvar w = 0; w < SF_WAYS; w++) begin : g_sel
    assign way_empty[w] = s2_uncorr_r[w] || !s2_live_r[w];
    assign way_free[w] = way_empty[w] && !s2_lock_r[w] && !poison_copy[w];
    assign way_eligible[w] = !way_empty[w] && !s2_lock_r[w] && !poison_copy[w]
                           && !s2_entry_r[w].poison;
  end

  zci_sf_plru u_plru (
      .i_tree        (s2_side_r[SF_LRU_W-1:0]),
      .i_eligible    (way_eligible),
      .o_victim_valid(plru_valid),
      .o_victim_way  (plru_way),
      .i_touch_way   (upd_r.way),
      .o_touch_tree  (touch_tree),
      .o_touch_mask  (touch_mask)
  );

  assign hit_way          = lowest_way(s2_match_r);
  assign free_way         = lowest_way(way_free);
  assign any_corr         = |s2_corr_r;
  assign any_uncorr       = |s2_uncorr_r;
  assign late_update      = upd_accept && (i_upd.set == s2_set_r);

  // Scrub one corrected way, and drop the scrub if an update to the set came after the read
  assign rep_way_nxt      = lowest_way(s2_corr_r);
  assign rep_scrub_nxt    = any_corr && !s2_stale_r;
  assign rep_degraded_nxt = any_uncorr && !side_degraded;
  assign rep_valid_nxt    = s2_valid_r && (rep_scrub_nxt || rep_degraded_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rep_valid_r <= 1'b0;
    end else begin
      rep_valid_r <= rep_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rep_set_r      <= s2_set_r;
    rep_way_r      <= rep_way_nxt;
    rep_entry_r    <= s2_entry_r[rep_way_nxt];
    rep_scrub_r    <= rep_scrub_nxt;
    rep_degraded_r <= rep_degraded_nxt;
  end

  // Register the response
  logic        rsp_valid_r;
  sf_lkp_rsp_t rsp_r;
  sf_lkp_rsp_t rsp_nxt;

  always_comb begin
    rsp_nxt                   = '0;
    rsp_nxt.trk               = s2_trk_r;
    rsp_nxt.hit               = |s2_match_r;
    rsp_nxt.hit_way           = hit_way;
    rsp_nxt.hit_entry         = s2_entry_r[hit_way];
    rsp_nxt.free_valid        = |way_free;
    rsp_nxt.free_way          = free_way;
    rsp_nxt.victim_valid      = !(|way_free) && plru_valid;
    rsp_nxt.victim_way        = plru_way;
    rsp_nxt.victim_entry      = s2_entry_r[plru_way];
    rsp_nxt.no_way            = !(|way_free) && !plru_valid;
    rsp_nxt.stale             = s2_stale_r || late_update || any_corr;
    rsp_nxt.degraded          = side_degraded || any_uncorr;
    rsp_nxt.lost_poison       = 1'b0;
    rsp_nxt.ecc_corrected     = any_corr;
    rsp_nxt.ecc_uncorrectable = any_uncorr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_r <= rsp_nxt;
  end

  assign o_lkp_rsp_valid = rsp_valid_r;
  assign o_lkp_rsp       = rsp_r;

  // Collect unused bits
  /* verilator lint_off UNUSEDSIGNAL */
  // The slice bit of the line address and the zero pad of each way word carry no filter state.
  logic unused_bits;
  always_comb begin
    unused_bits = i_lkp.line[0];
    for (int w = 0; w < SF_WAYS; w++) begin
      unused_bits ^= ^way_rdata[w][SF_MACRO_W-1:SF_CODE_W];
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  localparam int LKP_LATENCY = 3;

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  sf_tag_t hit_tag;
  assign hit_tag = o_lkp_rsp.hit_entry.tag;

  // Check init gating
  a_no_lkp_before_init :
  assert property (!init_done_r |-> !o_lkp_ready);
  a_no_upd_before_init :
  assert property (!init_done_r |-> !o_upd_ready);
  a_init_stays :
  assert property (init_done_r |=> init_done_r);

  // Check lookup latency and order
  a_lkp_answered :
  assert property (lkp_accept |-> ##LKP_LATENCY o_lkp_rsp_valid);
  a_rsp_accepted :
  assert property (o_lkp_rsp_valid |-> $past(lkp_accept, LKP_LATENCY));
  a_rsp_in_order :
  assert property (o_lkp_rsp_valid |-> o_lkp_rsp.trk == $past(i_lkp.trk, LKP_LATENCY));

  // Check array writes
  a_one_write_source :
  assert property ($onehot0({wr_init, wr_rep, wr_upd}));
  a_one_way_written :
  assert property (!wr_init |-> $onehot0(way_we));
  a_no_write_on_read :
  assert property (lkp_accept |-> !wr_any);

  // Check the hit
  a_hit_unique :
  assert property (s2_valid_r |-> $onehot0(s2_match_r));
  a_hit_tag :
  assert property (o_lkp_rsp_valid && o_lkp_rsp.hit |-> hit_tag == $past(lkp_tag, LKP_LATENCY));

  // Check free and victim ways
  a_free_unlocked :
  assert property (s2_valid_r && (|way_free) |-> !s2_lock_r[free_way]);
  a_victim_eligible :
  assert property (s2_valid_r && plru_valid |-> way_eligible[plru_way]);

  // Check that a held update drains
  a_upd_hold_bounded :
  assert property (upd_hold |-> ##LKP_LATENCY !upd_hold);
`endif

endmodule
