// Snoop filter slice

module zci_sf
  import zci_pkg::*;
#(
    parameter int SLICE = 0
) (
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
    output logic        o_upd_ready,

    // Quarantine and degraded sets
    input  ace_mask_t i_quar,
    input  logic      i_degraded_clear,
    output logic      o_walk_busy,
    output logic      o_degraded,

    // ECC events
    output logic o_flt_valid,
    output flt_t o_flt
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
  logic                       upd_valid_r;
  sf_upd_t                    upd_r;
  logic                       upd_valid_nxt;
  sf_upd_t                    upd_nxt;
  logic                       upd_hold;
  logic                       upd_accept;

  // Hold the repair write (scrub and degraded flag)
  logic                       rep_valid_r;
  sf_set_t                    rep_set_r;
  sf_way_t                    rep_way_r;
  sf_entry_t                  rep_entry_r;
  logic                       rep_scrub_r;
  logic                       rep_degraded_r;
  logic                       rep_valid_nxt;
  sf_way_t                    rep_way_nxt;
  logic                       rep_scrub_nxt;
  logic                       rep_degraded_nxt;
  logic                       rep_hold;

  // Walker port use
  logic                       walk_rd_plan;
  logic                       walk_rd_force;
  sf_set_t                    walk_rd_set;
  logic                       walk_wr;
  sf_set_t                    walk_wr_set;
  logic      [   SF_WAYS-1:0] walk_wr_way;
  logic      [SF_MACRO_W-1:0] walk_wr_word      [SF_WAYS];
  logic      [   SF_WAYS-1:0] walk_wr_poison;
  logic                       walk_wr_deg;
  logic                       walk_wr_deg_value;
  // The macros take the planned read, so the read strobe is only checked
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       walk_rd;
  /* verilator lint_on UNUSEDSIGNAL */

  // A walker write or forced read and a repair take the RAMs ahead of a
  // registered update, which waits in upd_r. A walker write also holds a repair.
  assign rep_hold      = rep_valid_r && walk_wr;
  assign upd_hold      = upd_valid_r && (rep_valid_r || walk_wr || walk_rd_force);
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
  logic                       wr_walk;
  logic                       wr_rep;
  logic                       wr_upd;
  logic                       wr_any;
  sf_set_t                    wr_set;
  sf_entry_t                  wr_raw;
  sf_entry_t                  wr_entry;
  logic      [  SF_ECC_W-1:0] wr_check;
  logic      [SF_MACRO_W-1:0] wr_word;

  assign wr_init = !init_done_r;
  assign wr_walk = init_done_r && walk_wr;
  assign wr_rep = init_done_r && rep_valid_r && !walk_wr;
  assign wr_upd = init_done_r && upd_valid_r && !upd_hold;
  assign wr_any = wr_init || wr_walk || wr_rep || wr_upd;
  assign wr_set = wr_init ? init_set_r : (wr_walk ? walk_wr_set : (wr_rep ? rep_set_r : upd_r.set));
  assign wr_raw = wr_rep ? rep_entry_r : (wr_upd ? upd_r.entry : '0);

  // Written entries never name a quarantined port
  assign wr_entry = sf_mask_entry(wr_raw, i_quar);

  zci_sf_ecc_enc u_enc (
      .i_entry(wr_entry),
      .o_check(wr_check)
  );

  assign wr_word = {PAD_W'(0), wr_check, wr_entry};

  // Accept a lookup in a cycle with no array write or walker read
  logic    lkp_accept;
  logic    lkp_slice;
  sf_set_t lkp_set;
  sf_tag_t lkp_tag;
  logic    port_free;
  logic    force_ok;

  assign o_lkp_ready = port_free && !walk_wr && !walk_rd_force;
  assign lkp_accept  = i_lkp_valid && o_lkp_ready;
  assign lkp_slice   = i_lkp.line[0];
  assign lkp_set     = i_lkp.line[SF_SET_W:1];
  assign lkp_tag     = i_lkp.line[LINE_ADDR_W-1-:SF_TAG_W];

  // The walker reads in a cycle that nothing else wants, or ahead of lookups and updates once starved
  assign port_free   = init_done_r && !rep_valid_r && !upd_valid_r;
  assign force_ok    = init_done_r && !rep_valid_r;

  // Select the lookup last, because its valid arrives late and the address
  // nets reach all 32 macros. A walker read planned from registers enables the
  // macros whether or not a lookup takes the cycle, and a cycle with no access
  // leaves the walker's set on the address.
  logic    ram_rd;
  sf_set_t ram_addr;
  sf_set_t side_raddr;

  assign ram_rd     = lkp_accept || walk_rd_plan;
  assign ram_addr   = lkp_accept ? lkp_set : (wr_any ? wr_set : walk_rd_set);
  assign side_raddr = lkp_accept ? lkp_set : walk_rd_set;

  // Read and check every way
  logic      [   SF_WAYS-1:0] way_we;
  logic      [SF_MACRO_W-1:0] way_rdata  [SF_WAYS];
  sf_entry_t                  chk_entry  [SF_WAYS];
  logic      [   SF_WAYS-1:0] chk_corr;
  logic      [   SF_WAYS-1:0] chk_uncorr;

  for (genvar w = 0; w < SF_WAYS; w++) begin : g_way
    assign way_we[w] = wr_init
                     || (wr_walk && walk_wr_way[w])
                     || (wr_rep && rep_scrub_r && (rep_way_r == sf_way_t'(w)))
                     || (wr_upd && (upd_r.way == sf_way_t'(w)));

    zci_ram_1p #(
        .DEPTH(SF_SETS),
        .WIDTH(SF_MACRO_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (way_we[w] || ram_rd),
        .i_we   (way_we[w]),
        .i_addr (ram_addr),
        .i_wdata(wr_walk ? walk_wr_word[w] : wr_word),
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

  assign side_wen = wr_any;

  // Mask each write to the bits it owns
  always_comb begin
    side_wdata = '0;
    side_wmask = '0;
    if (wr_init) begin
      side_wmask = '1;
    end else if (wr_walk) begin
      side_wdata[SIDE_POISON+:SF_WAYS] = walk_wr_poison;
      side_wmask[SIDE_POISON+:SF_WAYS] = walk_wr_way;
      side_wdata[SIDE_DEGRADED]        = walk_wr_deg_value;
      side_wmask[SIDE_DEGRADED]        = walk_wr_deg;
    end else if (wr_rep) begin
      side_wdata[SIDE_DEGRADED]               = 1'b1;
      side_wmask[SIDE_DEGRADED]               = rep_degraded_r;
      side_wdata[SIDE_POISON+int'(rep_way_r)] = wr_entry.poison;
      side_wmask[SIDE_POISON+int'(rep_way_r)] = rep_scrub_r;
    end else begin
      side_wdata[SIDE_POISON+int'(upd_r.way)] = wr_entry.poison;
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
      .i_ren  (ram_rd),
      .i_raddr(side_raddr),
      .o_rdata(side_rdata),
      .i_wen  (side_wen),
      .i_waddr(wr_set),
      .i_wdata(side_wdata),
      .i_wmask(side_wmask)
  );

  // Stage the lookup
  logic                  s1_valid_r;
  trk_t                  s1_trk_r;
  logic                  s1_slice_r;
  sf_set_t               s1_set_r;
  sf_tag_t               s1_tag_r;
  logic    [SF_WAYS-1:0] s1_lock_r;
  logic    [SF_WAYS-1:0] chk_tag_hit;
  logic                  s1_stale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= lkp_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_trk_r   <= i_lkp.trk;
    s1_slice_r <= lkp_slice;
    s1_set_r   <= lkp_set;
    s1_tag_r   <= lkp_tag;
    s1_lock_r  <= i_lkp.lock_mask;
  end

  // Compare tags
  for (genvar w = 0; w < SF_WAYS; w++) begin : g_cmp
    assign chk_tag_hit[w] = !chk_uncorr[w] && (chk_entry[w].tag == s1_tag_r);
  end

  // Register per-way flags
  logic                    s2_valid_r;
  trk_t                    s2_trk_r;
  logic                    s2_slice_r;
  sf_set_t                 s2_set_r;
  sf_tag_t                 s2_tag_r;
  logic      [SF_WAYS-1:0] s2_lock_r;
  sf_entry_t               s2_entry_r     [SF_WAYS];
  logic      [SF_WAYS-1:0] s2_tag_hit_r;
  logic      [SF_WAYS-1:0] s2_corr_r;
  logic      [SF_WAYS-1:0] s2_uncorr_r;
  logic      [ SIDE_W-1:0] s2_side_r;
  logic                    s2_stale_r;
  logic                    s2_written_r;
  logic                    s2_deg_seen_r;
  logic                    s2_deg_value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_trk_r    <= s1_trk_r;
    s2_slice_r  <= s1_slice_r;
    s2_set_r    <= s1_set_r;
    s2_tag_r    <= s1_tag_r;
    s2_lock_r   <= s1_lock_r;
    s2_entry_r  <= chk_entry;
    s2_tag_hit_r <= chk_tag_hit;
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

  // Note every array write and degraded flag write to the set of a lookup after its read
  logic deg_wr;
  logic deg_wr_value;

  assign deg_wr       = (wr_rep && rep_degraded_r) || (wr_walk && walk_wr_deg);
  assign deg_wr_value = wr_walk ? walk_wr_deg_value : 1'b1;

  always_ff @(posedge i_clk) begin
    s2_written_r   <= wr_any && wr_set == s1_set_r;
    s2_deg_seen_r  <= deg_wr && wr_set == s1_set_r;
    s2_deg_value_r <= deg_wr_value;
  end

  // Apply the quarantine mask to every way read
  sf_entry_t               view      [SF_WAYS];
  logic      [SF_WAYS-1:0] view_live;
  logic      [SF_WAYS-1:0] s2_match;

  for (genvar w = 0; w < SF_WAYS; w++) begin : g_view
    assign view[w]      = sf_mask_entry(s2_entry_r[w], i_quar);
    assign view_live[w] = sf_entry_valid(view[w]);
    assign s2_match[w]  = s2_tag_hit_r[w] && view_live[w];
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
  logic                  written_now;
  logic                  walk_deg_plan;
  sf_set_t               walk_deg_plan_set;
  logic                  walk_deg_plan_value;

  assign poison_copy = s2_side_r[SIDE_POISON+:SF_WAYS];
  assign written_now = wr_any && wr_set == s2_set_r;

  // Take the degraded flag as the last write to it leaves it, the walker's planned one included
  always_comb begin
    if (walk_deg_plan && walk_deg_plan_set == s2_set_r) side_degraded = walk_deg_plan_value;
    else if (deg_wr && wr_set == s2_set_r) side_degraded = deg_wr_value;
    else if (s2_deg_seen_r) side_degraded = s2_deg_value_r;
    else side_degraded = s2_side_r[SIDE_DEGRADED];
  end

  // A way with an uncorrectable word is offered as free, because its line is
  // rebuilt through the degraded set, unless its poison copy says it held poison.
  for (genvar w = 0; w < SF_WAYS; w++) begin : g_sel
    assign way_empty[w] = s2_uncorr_r[w] || !view_live[w];
    assign way_free[w] = way_empty[w] && !s2_lock_r[w] && !poison_copy[w];
    assign way_eligible[w] = !way_empty[w] && !s2_lock_r[w] && !poison_copy[w] && !view[w].poison;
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

  assign hit_way          = lowest_way(s2_match);
  assign free_way         = lowest_way(way_free);
  assign any_corr         = |s2_corr_r;
  assign any_uncorr       = |s2_uncorr_r;
  assign late_update      = upd_accept && (i_upd.set == s2_set_r);

  // Scrub one corrected way. Drop the scrub if an update to the set was taken after the read,
  // or another write reached the set, because that write may have scrubbed the same word.
  assign rep_way_nxt      = lowest_way(s2_corr_r);
  assign rep_scrub_nxt    = any_corr && !s2_stale_r && !s2_written_r && !written_now;
  assign rep_degraded_nxt = any_uncorr && !side_degraded;
  assign rep_valid_nxt    = s2_valid_r && (rep_scrub_nxt || rep_degraded_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rep_valid_r <= 1'b0;
    end else begin
      rep_valid_r <= rep_hold || rep_valid_nxt;
    end
  end

  // A walker write to the set of a held scrub has rewritten every corrected way it read
  always_ff @(posedge i_clk) begin
    if (!rep_hold) begin
      rep_set_r      <= s2_set_r;
      rep_way_r      <= rep_way_nxt;
      rep_entry_r    <= s2_entry_r[rep_way_nxt];
      rep_scrub_r    <= rep_scrub_nxt;
      rep_degraded_r <= rep_degraded_nxt;
    end else if (walk_wr_set == rep_set_r) begin
      rep_scrub_r <= 1'b0;
    end
  end

  // Register the response
  logic        rsp_valid_r;
  sf_lkp_rsp_t rsp_r;
  sf_lkp_rsp_t rsp_nxt;

  always_comb begin
    rsp_nxt                   = '0;
    rsp_nxt.trk               = s2_trk_r;
    rsp_nxt.hit               = |s2_match;
    rsp_nxt.hit_way           = hit_way;
    rsp_nxt.hit_entry         = view[hit_way];
    rsp_nxt.free_valid        = |way_free;
    rsp_nxt.free_way          = free_way;
    rsp_nxt.victim_valid      = !(|way_free) && plru_valid;
    rsp_nxt.victim_way        = plru_way;
    rsp_nxt.victim_entry      = view[plru_way];
    rsp_nxt.no_way            = !(|way_free) && !plru_valid;
    rsp_nxt.stale             = s2_stale_r || late_update || any_corr;
    rsp_nxt.degraded          = side_degraded || any_uncorr;
    rsp_nxt.lost_poison       = |(s2_uncorr_r & poison_copy);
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

  // Report ECC events. An uncorrectable word is counted when it degrades its set, by the
  // lookup or the walker step that finds it, and the two never meet in one cycle. A corrected
  // word is counted when it is written back, and those events wait their turn in a count.
  localparam int OWED_W = 16;

  logic                 flt_valid_r;
  flt_t                 flt_r;
  flt_t                 flt_nxt;
  logic                 flt_valid_nxt;
  sf_way_t              uncorr_way;
  logic                 lkp_uncorr_evt;
  logic                 walk_uncorr_evt;
  sf_way_t              walk_evt_way;
  logic    [SF_WAY_W:0] walk_corr_count;
  logic    [OWED_W-1:0] owed_r;
  logic    [  OWED_W:0] owed_sum;
  logic    [  OWED_W:0] owed_add;
  logic                 owed_take;

  assign uncorr_way = lowest_way(s2_uncorr_r);
  assign lkp_uncorr_evt = s2_valid_r && rep_degraded_nxt;
  assign owed_take = !lkp_uncorr_evt && !walk_uncorr_evt && owed_r != '0;
  assign owed_add        = (OWED_W + 1)'(wr_rep && rep_scrub_r) +
      (wr_walk ? (OWED_W + 1)'(walk_corr_count) : '0);
  assign owed_sum = {1'b0, owed_r} + owed_add - (OWED_W + 1)'(owed_take);

  always_comb begin
    flt_nxt       = '0;
    flt_nxt.chan  = CHAN_AR;
    flt_valid_nxt = 1'b1;
    if (lkp_uncorr_evt) begin
      flt_nxt.code = SYN_ECC_UNCORRECTABLE;
      flt_nxt.id   = id_t'(uncorr_way);
      flt_nxt.addr = {s2_tag_r, s2_set_r, s2_slice_r, LINE_OFS_W'(0)};
    end else if (walk_uncorr_evt) begin
      flt_nxt.code = SYN_ECC_UNCORRECTABLE;
      flt_nxt.id   = id_t'(walk_evt_way);
      flt_nxt.addr = {SF_TAG_W'(0), walk_wr_set, 1'(SLICE), LINE_OFS_W'(0)};
    end else begin
      flt_nxt.code  = SYN_ECC_CORRECTED;
      flt_valid_nxt = owed_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flt_valid_r <= 1'b0;
      owed_r      <= '0;
    end else begin
      flt_valid_r <= flt_valid_nxt;
      owed_r      <= owed_sum[OWED_W] ? '1 : owed_sum[OWED_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    flt_r <= flt_nxt;
  end

  assign o_flt_valid = flt_valid_r;
  assign o_flt       = flt_r;

  // Walk the sets for quarantine and degraded clear
  zci_sf_walk u_walk (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (init_done_r),
      .i_quar           (i_quar),
      .i_degraded_clear (i_degraded_clear),
      .i_port_free      (port_free),
      .i_lkp_valid      (i_lkp_valid),
      .i_force_ok       (force_ok),
      .o_rd             (walk_rd),
      .o_rd_plan        (walk_rd_plan),
      .o_rd_force       (walk_rd_force),
      .o_rd_set         (walk_rd_set),
      .i_entry          (chk_entry),
      .i_corr           (chk_corr),
      .i_uncorr         (chk_uncorr),
      .i_degraded       (side_rdata[SIDE_DEGRADED]),
      .i_way_we         (way_we),
      .i_wr_set         (wr_set),
      .i_deg_write      (wr_rep && rep_degraded_r),
      .i_deg_pending    (rep_valid_r && rep_degraded_r),
      .i_deg_pending_set(rep_set_r),
      .i_found_valid    (s2_valid_r && any_uncorr),
      .i_found_set      (s2_set_r),
      .o_wr_valid       (walk_wr),
      .o_wr_set         (walk_wr_set),
      .o_wr_way         (walk_wr_way),
      .o_wr_word        (walk_wr_word),
      .o_wr_poison      (walk_wr_poison),
      .o_wr_deg         (walk_wr_deg),
      .o_wr_deg_value   (walk_wr_deg_value),
      .o_deg_plan       (walk_deg_plan),
      .o_deg_plan_set   (walk_deg_plan_set),
      .o_deg_plan_value (walk_deg_plan_value),
      .o_evt_uncorr     (walk_uncorr_evt),
      .o_evt_way        (walk_evt_way),
      .o_evt_corr_count (walk_corr_count),
      .o_busy           (o_walk_busy),
      .o_degraded       (o_degraded)
  );

  // Collect unused bits
  /* verilator lint_off UNUSEDSIGNAL */
  // The zero pad of each way word carries no filter state.
  logic unused_bits;
  always_comb begin
    unused_bits = 1'b0;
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
  assert property ($onehot0({wr_init, wr_walk, wr_rep, wr_upd}));
  a_one_way_written :
  assert property (!wr_init && !wr_walk |-> $onehot0(way_we));
  a_no_write_on_read :
  assert property (lkp_accept |-> !wr_any);
  a_walk_read_alone :
  assert property (walk_rd |-> !wr_any && !lkp_accept);
  a_planned_read_alone :
  assert property (walk_rd_plan |-> !wr_any);
  a_read_enable :
  assert property (ram_rd == (lkp_accept || walk_rd));

  // Check the hit
  a_hit_unique :
  assert property (s2_valid_r |-> $onehot0(s2_match));
  a_hit_tag :
  assert property (o_lkp_rsp_valid && o_lkp_rsp.hit |-> hit_tag == $past(lkp_tag, LKP_LATENCY));

  // Check free and victim ways
  a_free_unlocked :
  assert property (s2_valid_r && (|way_free) |-> !s2_lock_r[free_way]);
  a_victim_eligible :
  assert property (s2_valid_r && plru_valid |-> way_eligible[plru_way]);

  // Check that held updates and repairs drain
  a_upd_hold_bounded :
  assert property (upd_hold |-> ##[1:5] !upd_hold);
  // Two walker reads in a row write in two cycles in a row, so a repair is held at most twice
  a_rep_hold_twice :
  assert property (rep_hold ##1 rep_hold |=> !rep_hold);
  a_rep_hold_alone :
  assert property (rep_hold |-> !rep_valid_nxt);

  // Check that the two sources of uncorrectable events never meet
  a_one_uncorrectable_event :
  assert property (!(lkp_uncorr_evt && walk_uncorr_evt));

  // Check that a dropped scrub is never written
  a_scrub_not_after_write :
  assert property (s2_valid_r && (s2_written_r || written_now) |-> !rep_scrub_nxt);

  // Check that no write names a quarantined port
  a_write_masked :
  assert property (wr_rep || wr_upd |-> (wr_entry.presence & i_quar) == '0);
`endif

endmodule
