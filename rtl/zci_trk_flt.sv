// Tracker fault events

module zci_trk_flt
  import zci_pkg::*;
  import zci_trk_pkg::*;
#(
    parameter int SLICE    = 0,
    parameter int TRACKERS = NUM_TRK
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_snp_rsp_valid,
    // Each source is read only for the fields of its own kind of event
    /* verilator lint_off UNUSEDSIGNAL */
    input  flt_note_t                 i_lkp,
    input  flt_note_t                 i_snp,
    input  snp_rsp_t                  i_snp_rsp,
    input  logic                      i_mem_rbeat_valid,
    input  mem_rbeat_t                i_mem_rbeat,
    input  logic                      i_mem_b_valid,
    input  mem_b_t                    i_mem_b,
    input  trk_state_t                i_state          [TRACKERS],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [TRACKERS-1:0] o_busy,
    output logic                      o_flt_valid,
    output flt_t                      o_flt
);

  // Tracker vectors at the size of this instance
  typedef logic [TRACKERS-1:0] trk_vec_t;

  localparam int RD_CNT_W = BEAT_W + 1;

  typedef logic [$clog2(NUM_ACE)-1:0] ace_idx_t;

  // Pending events, kept per tracker until they are logged. An event named after the request
  // comes from the lookup or from the snoop result, never both, so the two share one slot.
  trk_vec_t                               lkp_pend_r;
  trk_vec_t                               lkp_pend_nxt;
  syn_e      [TRACKERS-1:0]               lkp_code_r;
  syn_e      [TRACKERS-1:0]               lkp_code_nxt;
  chan_e     [TRACKERS-1:0]               lkp_chan_r;
  chan_e     [TRACKERS-1:0]               lkp_chan_nxt;
  trk_vec_t                               snp_pend_r;
  trk_vec_t                               snp_pend_nxt;
  ace_mask_t [TRACKERS-1:0]               snp_ports_r;
  ace_mask_t [TRACKERS-1:0]               snp_ports_nxt;
  logic      [TRACKERS-1:0][RD_CNT_W-1:0] rd_cnt_r;
  logic      [TRACKERS-1:0][RD_CNT_W-1:0] rd_cnt_nxt;
  trk_vec_t                               wr_pend_r;
  trk_vec_t                               wr_pend_nxt;
  port_t     [TRACKERS-1:0]               data_port_r;
  port_t     [TRACKERS-1:0]               data_port_nxt;
  ace_mask_t [TRACKERS-1:0]               cancel_pend_r;
  ace_mask_t [TRACKERS-1:0]               cancel_pend_nxt;

  trk_vec_t                               pend_any;
  trk_vec_t                               pick;
  logic                                   flt_valid_r;
  logic                                   flt_valid_nxt;
  flt_t                                   flt_r;
  flt_t                                   flt_nxt;

  for (genvar t = 0; t < TRACKERS; t++) begin : g_pend
    assign pend_any[t] = lkp_pend_r[t] || snp_pend_r[t] || rd_cnt_r[t] != '0 || wr_pend_r[t]
        || cancel_pend_r[t] != '0;
  end

  zci_rr_pick #(
      .N(TRACKERS)
  ) u_pick_flt (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (pend_any),
      .i_advance(1'b1),
      .o_grant  (pick)
  );

  // A whole tracker state is selected and only the syndrome fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    trk_t       index;
    trk_state_t entry;
    ace_mask_t  source;
    ace_idx_t   writer;
    ace_idx_t   snooped;

    lkp_pend_nxt    = lkp_pend_r;
    lkp_code_nxt    = lkp_code_r;
    lkp_chan_nxt    = lkp_chan_r;
    snp_pend_nxt    = snp_pend_r;
    snp_ports_nxt   = snp_ports_r;
    rd_cnt_nxt      = rd_cnt_r;
    wr_pend_nxt     = wr_pend_r;
    data_port_nxt   = data_port_r;
    cancel_pend_nxt = cancel_pend_r;

    // Log one event of the picked tracker, a snoop event or a cancel for its lowest port first
    index           = trk_index(pick);
    entry           = i_state[index];
    writer          = ace_idx_t'(mask_port(cancel_pend_r[index]));
    snooped         = ace_idx_t'(mask_port(snp_ports_r[index]));
    flt_valid_nxt   = pick != '0;
    flt_nxt         = flt_r;
    flt_nxt.addr    = {entry.line, LINE_OFS_W'(0)};
    flt_nxt.port    = entry.port;
    flt_nxt.id      = entry.id;

    // An eviction tracker has no requester, so its events name the snooped port
    if (entry.is_evict) begin
      flt_nxt.port = data_port_r[index];
      flt_nxt.id   = id_t'({1'(SLICE), index});
    end

    if (lkp_pend_r[index]) begin
      flt_nxt.code = lkp_code_r[index];
      flt_nxt.chan = lkp_chan_r[index];
      lkp_pend_nxt[index] = 1'b0;
    end else if (snp_pend_r[index]) begin
      flt_nxt.code = SYN_SNOOP_PROTOCOL;
      flt_nxt.chan = CHAN_CR;
      flt_nxt.port = port_t'(snooped);
      flt_nxt.id = id_t'({1'(SLICE), index});
      snp_ports_nxt[index][snooped] = 1'b0;
      snp_pend_nxt[index] = (snp_ports_r[index] & (snp_ports_r[index] - 1'b1)) != '0;
    end else if (cancel_pend_r[index] != '0) begin
      flt_nxt.code = SYN_MEM_WRITE_ERROR;
      flt_nxt.chan = CHAN_W;
      flt_nxt.port = port_t'(writer);
      flt_nxt.id = id_t'({1'(SLICE), index});
      cancel_pend_nxt[index][writer] = 1'b0;
    end else if (rd_cnt_r[index] != '0) begin
      flt_nxt.code = SYN_MEM_READ_ERROR;
      flt_nxt.chan = CHAN_AR;
      rd_cnt_nxt[index] = rd_cnt_r[index] - RD_CNT_W'(1);
    end else begin
      flt_nxt.code = SYN_MEM_WRITE_ERROR;
      flt_nxt.chan = CHAN_AW;
      wr_pend_nxt[index] = 1'b0;
    end
    if (pick == '0) flt_nxt = flt_r;

    // Record new events
    if (i_lkp.valid) begin
      lkp_pend_nxt[i_lkp.trk] = 1'b1;
      lkp_code_nxt[i_lkp.trk] = i_lkp.code;
      lkp_chan_nxt[i_lkp.trk] = i_lkp.chan;
    end
    if (i_snp.valid) begin
      lkp_pend_nxt[i_snp.trk] = 1'b1;
      lkp_code_nxt[i_snp.trk] = i_snp.code;
      lkp_chan_nxt[i_snp.trk] = i_snp.chan;
    end
    if (i_snp.snooped != '0) begin
      snp_pend_nxt[i_snp.trk]  = 1'b1;
      snp_ports_nxt[i_snp.trk] = i_snp.snooped;
    end
    if (i_mem_rbeat_valid && i_mem_rbeat.err) begin
      rd_cnt_nxt[i_mem_rbeat.trk] = rd_cnt_nxt[i_mem_rbeat.trk] + RD_CNT_W'(1);
    end
    if (i_mem_b_valid && i_mem_b.err) wr_pend_nxt[i_mem_b.trk] = 1'b1;

    // Keep one event per cancelled writer, because a tracker can wait on the pending writes
    // of several ports and each cancel must name its own writer
    for (int t = 0; t < TRACKERS; t++) begin
      cancel_pend_nxt[t] = cancel_pend_nxt[t] | i_state[t].cancel_hit;
    end

    // Note the port whose data a snoop returned, lowest first, else the lowest target
    source = '0;
    if (i_snp_rsp_valid) begin
      source = (i_snp_rsp.data & i_snp_rsp.pass_dirty) != '0 ?
          (i_snp_rsp.data & i_snp_rsp.pass_dirty) : i_state[i_snp_rsp.trk].targets;
      if (source != '0) data_port_nxt[i_snp_rsp.trk] = mask_port(source);
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lkp_pend_r  <= '0;
      snp_pend_r  <= '0;
      snp_ports_r <= '0;
      rd_cnt_r    <= '0;
      wr_pend_r   <= '0;
      cancel_pend_r <= '0;
      flt_valid_r <= 1'b0;
    end else begin
      lkp_pend_r  <= lkp_pend_nxt;
      snp_pend_r  <= snp_pend_nxt;
      snp_ports_r <= snp_ports_nxt;
      rd_cnt_r    <= rd_cnt_nxt;
      wr_pend_r   <= wr_pend_nxt;
      cancel_pend_r <= cancel_pend_nxt;
      flt_valid_r <= flt_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    lkp_code_r  <= lkp_code_nxt;
    lkp_chan_r  <= lkp_chan_nxt;
    data_port_r <= data_port_nxt;
    flt_r       <= flt_nxt;
  end

  assign o_busy      = pend_any;
  assign o_flt_valid = flt_valid_r;
  assign o_flt       = flt_r;

`ifndef SYNTHESIS
  // Fields of the waiting events as they stood when each was raised. They are kept in
  // registers, because Verilator 5.052 gives $past of a signal declared inside a generate
  // loop the value of the first loop's copy.
  trk_vec_t                  raise;
  trk_vec_t                  named_raise;
  trk_vec_t                  named_pend;
  port_t      [TRACKERS-1:0] named_port;
  id_t        [TRACKERS-1:0] named_id;
  line_addr_t [TRACKERS-1:0] raise_line_r;
  port_t      [TRACKERS-1:0] raise_port_r;
  id_t        [TRACKERS-1:0] raise_id_r;
  logic                      logged_r;
  logic                      logged_named_r;
  line_addr_t                logged_line_r;
  port_t                     logged_port_r;
  id_t                       logged_id_r;

  // Split the events named after the tracker from the snooped and cancelled ones
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      named_raise[t] = (i_lkp.valid && i_lkp.trk == trk_t'(t))
          || (i_snp.valid && i_snp.trk == trk_t'(t))
          || (i_mem_rbeat_valid && i_mem_rbeat.err && i_mem_rbeat.trk == trk_t'(t))
          || (i_mem_b_valid && i_mem_b.err && i_mem_b.trk == trk_t'(t));
      raise[t] = named_raise[t] || (i_snp.snooped != '0 && i_snp.trk == trk_t'(t))
          || i_state[t].cancel_hit != '0;
      named_pend[t] = lkp_pend_r[t] || rd_cnt_r[t] != '0 || wr_pend_r[t];
      named_port[t] = i_state[t].is_evict ? data_port_r[t] : i_state[t].port;
      named_id[t] = i_state[t].is_evict ? id_t'({1'(SLICE), trk_t'(t)}) : i_state[t].id;
    end
  end

  // Capture the fields of the first event of each group and of each logged event
  always_ff @(posedge i_clk) begin
    trk_t index;
    index = trk_index(pick);
    for (int t = 0; t < TRACKERS; t++) begin
      if (raise[t] && !pend_any[t]) raise_line_r[t] <= i_state[t].line;
      if (named_raise[t] && !named_pend[t]) begin
        raise_port_r[t] <= i_state[t].is_evict ? data_port_nxt[t] : i_state[t].port;
        raise_id_r[t]   <= named_id[t];
      end
    end
    logged_r       <= i_rst_n && pick != '0;
    logged_named_r <= lkp_pend_r[index] || (!snp_pend_r[index] && cancel_pend_r[index] == '0);
    logged_line_r  <= raise_line_r[index];
    logged_port_r  <= raise_port_r[index];
    logged_id_r    <= raise_id_r[index];
  end

  a_event_logged_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   logged_r |-> flt_r.addr == {logged_line_r, LINE_OFS_W'(0)} &&
                   (!logged_named_r || (flt_r.port == logged_port_r && flt_r.id == logged_id_r)));

  for (genvar t = 0; t < TRACKERS; t++) begin : g_checks
    a_event_line_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     pend_any[t] |-> i_state[t].line == raise_line_r[t]);
    a_event_port_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     named_pend[t] |-> named_port[t] == raise_port_r[t] &&
                     named_id[t] == raise_id_r[t]);
    a_cancel_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (i_state[t].cancel_hit & cancel_pend_r[t]) == '0);
    a_pend_on_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_any[t] |-> i_state[t].valid);
    a_rd_cnt_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_cnt_r[t] <= RD_CNT_W'(LINE_BEATS));
    a_lkp_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_lkp.valid && i_lkp.trk == trk_t'(t)) || (i_snp.valid && i_snp.trk == trk_t'(t))
        |-> !lkp_pend_r[t]);
    a_snp_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_snp.snooped != '0 && i_snp.trk == trk_t'(t) |-> !snp_pend_r[t]);
    a_snp_ports :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        snp_pend_r[t] == (snp_ports_r[t] != '0));
    a_wr_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_mem_b_valid && i_mem_b.err && i_mem_b.trk == trk_t'(t) |-> !wr_pend_r[t]);
  end
  a_named_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(i_lkp.valid && i_snp.valid && i_lkp.trk == i_snp.trk));
  a_pick_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pick & ~pend_any) == '0);
`endif

endmodule
