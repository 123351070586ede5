// Filter walker

module zci_sf_walk
  import zci_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_init_done,
    input ace_mask_t i_quar,
    input logic      i_degraded_clear,

    // Macro port
    input  logic    i_port_free,
    input  logic    i_lkp_valid,
    input  logic    i_force_ok,
    output logic    o_rd,
    output logic    o_rd_plan,
    output logic    o_rd_force,
    output sf_set_t o_rd_set,

    // Words and degraded flag read in the previous cycle
    input sf_entry_t               i_entry   [SF_WAYS],
    input logic      [SF_WAYS-1:0] i_corr,
    input logic      [SF_WAYS-1:0] i_uncorr,
    input logic                    i_degraded,

    // Other array writes of this cycle, and a degraded flag write still held
    input logic    [SF_WAYS-1:0] i_way_we,
    input sf_set_t               i_wr_set,
    input logic                  i_deg_write,
    input logic                  i_deg_pending,
    input sf_set_t               i_deg_pending_set,

    // Uncorrectable word found by a lookup
    input logic    i_found_valid,
    input sf_set_t i_found_set,

    // Walker write
    output logic                     o_wr_valid,
    output sf_set_t                  o_wr_set,
    output logic    [   SF_WAYS-1:0] o_wr_way,
    output logic    [SF_MACRO_W-1:0] o_wr_word     [SF_WAYS],
    output logic    [   SF_WAYS-1:0] o_wr_poison,
    output logic                     o_wr_deg,
    output logic                     o_wr_deg_value,

    // Flag write planned for the next cycle
    output logic    o_deg_plan,
    output sf_set_t o_deg_plan_set,
    output logic    o_deg_plan_value,

    // ECC events of the write
    output logic                 o_evt_uncorr,
    output sf_way_t              o_evt_way,
    output logic    [SF_WAY_W:0] o_evt_corr_count,

    output logic o_busy,
    output logic o_degraded
);

  // A walk waits this many cycles for an idle macro cycle, then takes one.
  localparam int WALK_WAIT = 15;
  localparam int WAIT_W = $clog2(WALK_WAIT + 1);
  localparam int LEFT_W = SF_SET_W + 1;
  localparam int PAD_W = SF_MACRO_W - SF_CODE_W;

  // Sets left in each walk
  logic      [NUM_ACE-1:0][LEFT_W-1:0] port_left_r;
  logic      [ LEFT_W-1:0]             clear_left_r;
  ace_mask_t                           quar_seen_r;
  ace_mask_t                           quar_new;
  ace_mask_t                           port_active;
  logic                                clear_active;
  logic                                want;

  assign quar_new     = i_quar & ~quar_seen_r;
  assign clear_active = clear_left_r != '0;
  assign want         = (|port_active) || clear_active;

  for (genvar p = 0; p < NUM_ACE; p++) begin : g_active
    assign port_active[p] = port_left_r[p] != '0;
  end

  // Take an idle macro cycle, or force one after the wait
  logic    [WAIT_W-1:0] wait_r;
  logic                 starved;
  sf_set_t              ptr_r;
  logic                 wr_valid_r;

  assign starved    = wait_r == WAIT_W'(WALK_WAIT);
  assign o_rd_force = i_init_done && want && starved && i_force_ok && !wr_valid_r;
  assign o_rd_set   = ptr_r;

  // Plan the read from registers alone. A lookup offered in this cycle takes
  // the port from a read that is not forced.
  assign o_rd_plan  = o_rd_force || (i_init_done && want && i_port_free && !wr_valid_r);
  assign o_rd       = o_rd_force || (o_rd_plan && !i_lkp_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r       <= '0;
      ptr_r        <= '0;
      quar_seen_r  <= '0;
      port_left_r  <= '0;
      clear_left_r <= '0;
    end else begin
      quar_seen_r <= i_quar;
      ptr_r       <= ptr_r + sf_set_t'(o_rd);

      if (o_rd) begin
        wait_r <= '0;
      end else if (want && !starved) begin
        wait_r <= wait_r + 1'b1;
      end

      // Start a new walk at once, over every set from the next one read
      for (int p = 0; p < NUM_ACE; p++) begin
        if (quar_new[p]) begin
          port_left_r[p] <= LEFT_W'(SF_SETS);
        end else if (o_rd && port_active[p]) begin
          port_left_r[p] <= port_left_r[p] - 1'b1;
        end
      end

      if (i_degraded_clear) begin
        clear_left_r <= LEFT_W'(SF_SETS);
      end else if (o_rd && clear_active) begin
        clear_left_r <= clear_left_r - 1'b1;
      end
    end
  end

  // Stage the read
  logic    s1_valid_r;
  sf_set_t s1_set_r;
  logic    s1_clear_r;
  logic    s1_clear_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r      <= 1'b0;
      s1_clear_r      <= 1'b0;
      s1_clear_last_r <= 1'b0;
    end else begin
      s1_valid_r      <= o_rd;
      s1_clear_r      <= o_rd && clear_active;
      s1_clear_last_r <= o_rd && clear_left_r == LEFT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    s1_set_r <= o_rd_set;
  end

  // Note every set in which a lookup finds an uncorrectable word. Its broken way may be written
  // again before a clear walk reads the set, and the line it lost may have been cached after the
  // flush, so that walk must keep the set degraded. A set ahead of a running clear walk is held for
  // that walk, and any other set for the next one. A walk holds two sets and the next walk one, and
  // a further set spoils the walk, which then clears no further flag and leaves the slice degraded.
  localparam int HELD = 2;

  logic               found_ahead;
  logic               found_later;
  logic               found_held;
  logic    [HELD-1:0] held_r;
  sf_set_t            held_set_r     [HELD];
  logic    [HELD-1:0] held_hits;
  logic    [HELD-1:0] held_free;
  logic    [HELD-1:0] held_take;
  logic               held_hit;
  logic               held_full;
  logic               spoiled_r;
  logic               next_r;
  sf_set_t            next_set_r;
  logic               next_spoiled_r;
  sf_set_t            found_offset;

  assign found_offset = i_found_set - ptr_r;
  assign found_ahead  = i_found_valid && clear_active && LEFT_W'(found_offset) < clear_left_r;
  assign found_later  = i_found_valid && !found_ahead;

  for (genvar h = 0; h < HELD; h++) begin : g_held
    assign held_hits[h] = s1_clear_r && held_r[h] && held_set_r[h] == s1_set_r;
    assign held_free[h] = !held_r[h] || held_hits[h];
  end

  assign held_hit   = |held_hits;
  assign found_held = (!held_free[0] && held_set_r[0] == i_found_set)
                    || (!held_free[1] && held_set_r[1] == i_found_set);
  assign held_full  = held_free == '0;
  assign held_take  = found_ahead && !found_held ? {!held_free[0] && held_free[1], held_free[0]} :
      '0;

  // Choose the ways to rewrite. A way written by an update or repair in this
  // cycle already holds newer data, so the walker leaves it alone.
  sf_entry_t               masked       [SF_WAYS];
  logic      [SF_WAYS-1:0] cancel;
  logic      [SF_WAYS-1:0] rewrite;
  logic                    same_set;
  logic                    deg_held;
  logic                    deg_known;
  logic                    deg_new;
  logic                    deg_write;
  logic                    deg_value;
  logic                    wr_valid_nxt;
  sf_way_t                 uncorr_way;

  assign same_set = i_wr_set == s1_set_r;

  for (genvar w = 0; w < SF_WAYS; w++) begin : g_rewrite
    assign masked[w] = sf_mask_entry(i_entry[w], i_quar);
    assign cancel[w] = i_way_we[w] && same_set;
    assign rewrite[w] = s1_valid_r && !i_uncorr[w] && !cancel[w]
                      && (i_corr[w] || masked[w] != i_entry[w]);
  end

  always_comb begin
    uncorr_way = '0;
    for (int w = SF_WAYS - 1; w >= 0; w--) begin
      if (i_uncorr[w]) uncorr_way = sf_way_t'(w);
    end
  end

  // A repair that sets the flag of this set lands around the walker write, and it counts
  // the error itself. Any walk sets the flag of a set that was not degraded and counts a
  // new error. A clear keeps a set degraded while it holds an uncorrectable word or was
  // noted above.
  assign deg_held         = i_deg_pending && i_deg_pending_set == s1_set_r;
  assign deg_known        = i_degraded || deg_held;
  assign deg_new          = s1_valid_r && (|i_uncorr) && !deg_known;
  assign deg_value        = (|i_uncorr) || held_hit;
  assign deg_write        = deg_new || (s1_clear_r && !deg_held && (deg_value || !spoiled_r));
  assign wr_valid_nxt     = (|rewrite) || deg_write;

  assign o_deg_plan       = deg_write;
  assign o_deg_plan_set   = s1_set_r;
  assign o_deg_plan_value = deg_value;

  // Register the write
  sf_set_t                 wr_set_r;
  logic      [SF_WAYS-1:0] wr_way_r;
  sf_entry_t               wr_entry_r     [SF_WAYS];
  logic                    wr_deg_r;
  logic                    wr_deg_value_r;
  logic                    wr_evt_r;
  sf_way_t                 wr_evt_way_r;
  logic      [SF_WAYS-1:0] wr_corr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= wr_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_set_r       <= s1_set_r;
    wr_way_r       <= rewrite;
    wr_entry_r     <= masked;
    wr_deg_r       <= deg_write;
    wr_deg_value_r <= deg_value;
    wr_evt_r       <= deg_new;
    wr_evt_way_r   <= uncorr_way;
    wr_corr_r      <= rewrite & i_corr;
  end

  // Encode the written words, masked again for a port quarantined since the read
  for (genvar w = 0; w < SF_WAYS; w++) begin : g_word
    sf_entry_t                entry;
    logic      [SF_ECC_W-1:0] check;

    assign entry = sf_mask_entry(wr_entry_r[w], i_quar);

    zci_sf_ecc_enc u_enc (
        .i_entry(entry),
        .o_check(check)
    );

    assign o_wr_word[w]   = {PAD_W'(0), check, entry};
    assign o_wr_poison[w] = entry.poison;
  end

  assign o_wr_valid     = wr_valid_r;
  assign o_wr_set       = wr_set_r;
  assign o_wr_way       = wr_way_r;
  assign o_wr_deg       = wr_deg_r;
  assign o_wr_deg_value = wr_deg_value_r;

  // Count the errors the write removes or records
  always_comb begin
    o_evt_corr_count = '0;
    for (int w = 0; w < SF_WAYS; w++) begin
      o_evt_corr_count = o_evt_corr_count + (SF_WAY_W + 1)'(wr_corr_r[w]);
    end
  end

  assign o_evt_uncorr = wr_valid_r && wr_evt_r;
  assign o_evt_way    = wr_evt_way_r;

  // Track whether any set is degraded. A clear walk ends at the check of its
  // last set, and counts every degraded flag written since it started.
  logic deg_any_r;
  logic deg_kept_r;
  logic deg_set;
  logic clear_done;

  assign deg_set    = i_deg_write || (deg_write && deg_value);
  assign clear_done = s1_clear_last_r && !clear_active && !i_degraded_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deg_any_r  <= 1'b0;
      deg_kept_r <= 1'b0;
    end else begin
      deg_kept_r <= !i_degraded_clear && (deg_kept_r || deg_set);
      deg_any_r  <= clear_done ? deg_kept_r || deg_set || spoiled_r : deg_any_r || deg_set;
    end
  end

  // Merge the notes into a new clear walk, which reads every set after them. The candidates are
  // the sets still held, the set noted for the next walk and a set found in this cycle, and a
  // third distinct set spoils the new walk.
  localparam int CANDIDATES = HELD + 2;

  logic    [CANDIDATES-1:0] cand_valid;
  sf_set_t                  cand_set   [CANDIDATES];
  logic    [      HELD-1:0] start_held;
  sf_set_t                  start_set  [      HELD];
  logic                     start_clash;

  assign cand_valid  = {i_found_valid, next_r, ~held_free};
  assign cand_set[0] = held_set_r[0];
  assign cand_set[1] = held_set_r[1];
  assign cand_set[2] = next_set_r;
  assign cand_set[3] = i_found_set;

  always_comb begin
    start_held  = '0;
    start_set   = '{default: '0};
    start_clash = 1'b0;

    // Take the first candidate, then the first one with another set
    for (int c = CANDIDATES - 1; c >= 0; c--) begin
      if (cand_valid[c]) begin
        start_held[0] = 1'b1;
        start_set[0]  = cand_set[c];
      end
    end
    for (int c = CANDIDATES - 1; c >= 0; c--) begin
      if (cand_valid[c] && cand_set[c] != start_set[0]) begin
        start_held[1] = 1'b1;
        start_set[1]  = cand_set[c];
      end
    end

    // Spoil the walk when a candidate fits neither
    for (int c = 0; c < CANDIDATES; c++) begin
      if (cand_valid[c] && cand_set[c] != start_set[0] && cand_set[c] != start_set[1]) begin
        start_clash = 1'b1;
      end
    end
  end

  // Hold the noted sets until the walker reads them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r    <= '0;
      spoiled_r <= 1'b0;
    end else if (i_degraded_clear) begin
      held_r    <= start_held;
      spoiled_r <= spoiled_r || next_spoiled_r || start_clash;
    end else begin
      if (clear_done) spoiled_r <= 1'b0;
      if (found_ahead && !found_held && held_full) spoiled_r <= 1'b1;
      held_r <= (held_r & ~held_hits) | held_take;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < HELD; h++) begin
      if (i_degraded_clear) held_set_r[h] <= start_set[h];
      else if (held_take[h]) held_set_r[h] <= i_found_set;
    end
  end

  // Hold a set found behind the walker, or with no clear walk running, for the next walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_degraded_clear) begin
      next_r         <= 1'b0;
      next_spoiled_r <= 1'b0;
    end else if (found_later && !next_r) begin
      next_r <= 1'b1;
    end else if (found_later && next_set_r != i_found_set) begin
      next_spoiled_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (found_later && !next_r) next_set_r <= i_found_set;
  end

  assign o_busy     = want || s1_valid_r || wr_valid_r;
  assign o_degraded = deg_any_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Check macro port use
  a_no_read_on_write :
  assert property (o_rd |-> !wr_valid_r);
  a_read_planned :
  assert property (o_rd |-> o_rd_plan);
  a_force_only_starved :
  assert property (o_rd_force |-> starved);
  a_write_after_read :
  assert property (wr_valid_r |-> $past(s1_valid_r));
  a_read_before_init :
  assert property (!i_init_done |-> !o_rd);

  // A starved walk takes the next cycle that no write holds, within three repairs
  a_forced_when_starved :
  assert property (i_init_done && want && starved && i_force_ok && !wr_valid_r |-> o_rd);
  a_starved_bounded :
  assert property (i_init_done && want && starved |-> ##[0:3] o_rd);

  // Walked ways never take an uncorrectable word
  a_no_uncorrectable_rewrite :
  assert property ((rewrite & i_uncorr) == '0);

  // A new uncorrectable word is reported with the write that degrades its set
  a_event_sets_flag :
  assert property (o_evt_uncorr |-> o_wr_deg && o_wr_deg_value);

  // A walk holds each noted set once
  a_held_distinct :
  assert property (&held_r |-> held_set_r[0] != held_set_r[1]);

  // A clear walk never clears the flag of the set it holds
  a_held_kept :
  assert property (held_hit |-> deg_value && (deg_write || deg_held));
`endif

endmodule
