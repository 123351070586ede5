// Tracker request queues

module zci_trk_issue
  import zci_pkg::*;
  import zci_trk_pkg::*;
#(
    parameter int TRACKERS = NUM_TRK
) (
    input logic       i_clk,
    input logic       i_rst_n,
    // A whole tracker state is passed in and only the fields of each queue are read
    /* verilator lint_off UNUSEDSIGNAL */
    input trk_state_t i_state[TRACKERS],
    /* verilator lint_on UNUSEDSIGNAL */

    // Requests and grants
    input  logic [TRACKERS-1:0] i_req_snp,
    input  logic [TRACKERS-1:0] i_req_rd,
    input  logic [TRACKERS-1:0] i_req_wr,
    input  logic [TRACKERS-1:0] i_req_upd,
    input  logic [TRACKERS-1:0] i_req_cpl,
    input  logic [TRACKERS-1:0] i_req_retire,
    output logic [TRACKERS-1:0] o_grant_snp,
    output logic [TRACKERS-1:0] o_grant_rd,
    output logic [TRACKERS-1:0] o_grant_wr,
    output logic [TRACKERS-1:0] o_grant_upd,
    output logic [TRACKERS-1:0] o_grant_cpl,
    output logic [TRACKERS-1:0] o_grant_retire,
    output logic                o_retire_valid,
    output trk_t                o_retire_trk,
    output logic [TRACKERS-1:0] o_upd_done,
    output logic [TRACKERS-1:0] o_cpl_taken,

    // Hand-over, which clears its tracker's line buffer line
    input logic i_handover_valid,
    input trk_t i_handover_trk,

    // Requests taken straight from a decision or a data beat
    input  logic                      i_lkp_cmd_valid,
    // Only the direct-issue fields of a lookup decision are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  trk_cmd_t                  i_lkp_cmd,
    input  lkp_info_t                 i_lkp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_snp_cmd_valid,
    // Only the completion fields of a snoop decision are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  trk_cmd_t                  i_snp_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_mem_rbeat_valid,
    // Beats of one read arrive in order, so only the last flag is needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_rbeat_t                i_mem_rbeat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      o_rd_direct_ok,
    output logic                      o_snp_direct_ok,
    output logic                      o_cpl_direct_ok,
    output logic       [TRACKERS-1:0] o_cpl_direct_sel,

    // Other units
    output logic     o_snp_valid,
    output snp_req_t o_snp,
    input  logic     i_snp_ready,
    output logic     o_mem_rd_valid,
    output mem_req_t o_mem_rd,
    input  logic     i_mem_rd_ready,
    output logic     o_mem_wr_valid,
    output mem_req_t o_mem_wr,
    input  logic     i_mem_wr_ready,
    output logic     o_upd_valid,
    output sf_upd_t  o_upd,
    input  logic     i_upd_ready,
    output logic     o_cpl_valid,
    output cpl_t     o_cpl,
    input  logic     i_cpl_ready,
    output logic     o_lbuf_clear_valid,
    output trk_t     o_lbuf_clear_trk
);

  // Tracker vectors at the size of this instance
  typedef logic [TRACKERS-1:0] trk_vec_t;

  localparam logic [PROT_W-1:0] EVICT_SNOOP_PROT = 3'b010;

  trk_vec_t pick_snp;
  trk_vec_t pick_rd;
  trk_vec_t pick_wr;
  trk_vec_t pick_upd;
  trk_vec_t pick_cpl;
  trk_vec_t pick_retire;
  logic     snp_load;
  logic     rd_load;
  logic     wr_load;
  logic     upd_load;
  logic     cpl_load;
  logic     snp_valid_r;
  logic     rd_valid_r;
  logic     wr_valid_r;
  logic     upd_valid_r;
  logic     cpl_valid_r;
  snp_req_t snp_r;
  mem_req_t rd_r;
  mem_req_t wr_r;
  sf_upd_t  upd_r;
  trk_t     upd_trk_r;
  cpl_t     cpl_r;
  logic     snp_valid_nxt;
  logic     rd_valid_nxt;
  logic     wr_valid_nxt;
  logic     upd_valid_nxt;
  logic     cpl_valid_nxt;
  snp_req_t snp_nxt;
  mem_req_t rd_nxt;
  mem_req_t wr_nxt;
  sf_upd_t  upd_nxt;
  cpl_t     cpl_nxt;
  logic     lbuf_clear_r;
  trk_t     lbuf_clear_trk_r;

  assign snp_load = !snp_valid_r || i_snp_ready;
  assign rd_load  = !rd_valid_r || i_mem_rd_ready;
  assign wr_load  = !wr_valid_r || i_mem_wr_ready;
  assign upd_load = !upd_valid_r || i_upd_ready;
  assign cpl_load = !cpl_valid_r || i_cpl_ready;

  zci_rr_pick #(
      .N(TRACKERS)
  ) u_pick_snp (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_req_snp),
      .i_advance(snp_load),
      .o_grant  (pick_snp)
  );

  zci_rr_pick #(
      .N(TRACKERS)
  ) u_pick_rd (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_req_rd),
      .i_advance(rd_load),
      .o_grant  (pick_rd)
  );

  zci_rr_pick #(
      .N(TRACKERS)
  ) u_pick_wr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_req_wr),
      .i_advance(wr_load),
      .o_grant  (pick_wr)
  );

  zci_rr_pick #(
      .N(TRACKERS)
  ) u_pick_upd (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_req_upd),
      .i_advance(upd_load),
      .o_grant  (pick_upd)
  );

  zci_rr_pick #(
      .N(TRACKERS)
  ) u_pick_cpl (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_req_cpl),
      .i_advance(cpl_load),
      .o_grant  (pick_cpl)
  );

  // Hold retirement in a cycle in which a hand-over takes the line buffer clear
  zci_rr_pick #(
      .N(TRACKERS)
  ) u_pick_retire (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_req_retire),
      .i_advance(!i_handover_valid),
      .o_grant  (pick_retire)
  );

  assign o_grant_snp     = snp_load ? pick_snp : '0;
  assign o_grant_rd      = rd_load ? pick_rd : '0;
  assign o_grant_wr      = wr_load ? pick_wr : '0;
  assign o_grant_upd     = upd_load ? pick_upd : '0;
  assign o_grant_cpl     = cpl_load ? pick_cpl : '0;
  assign o_grant_retire  = i_handover_valid ? '0 : pick_retire;
  assign o_retire_valid  = |o_grant_retire;
  assign o_retire_trk    = trk_index(pick_retire);

  assign o_rd_direct_ok  = rd_load && i_req_rd == '0;
  assign o_snp_direct_ok = snp_load && i_req_snp == '0;
  assign o_cpl_direct_ok = cpl_load && i_req_cpl == '0;

  // Snoop requests
  always_comb begin
    trk_t index;
    index         = trk_index(pick_snp);
    snp_valid_nxt = snp_valid_r && !i_snp_ready;
    snp_nxt       = snp_r;
    if (snp_load && |pick_snp) begin
      snp_valid_nxt   = 1'b1;
      snp_nxt.trk     = index;
      snp_nxt.addr    = {i_state[index].line, LINE_OFS_W'(0)};
      snp_nxt.snoop   = i_state[index].snoop_type;
      snp_nxt.targets = i_state[index].targets;
      snp_nxt.prot    = i_state[index].prot;

      // An eviction tracker stores no protection of the victim, so its snoop is sent as non-secure data
      if (i_state[index].is_evict) begin
        snp_nxt.prot = EVICT_SNOOP_PROT;
      end
    end else if (i_lkp_cmd_valid && i_lkp_cmd.snoop_direct) begin
      snp_valid_nxt   = 1'b1;
      snp_nxt.trk     = i_lkp.trk;
      snp_nxt.addr    = {i_lkp.line, LINE_OFS_W'(0)};
      snp_nxt.snoop   = i_lkp_cmd.snoop_type;
      snp_nxt.targets = i_lkp_cmd.targets;
      snp_nxt.prot    = i_state[i_lkp.trk].prot;
    end
  end

  // Memory request for the line of one tracker
  function automatic mem_req_t mem_req(trk_t trk, line_addr_t line, logic [PROT_W-1:0] prot);
    mem_req_t result;
    result.trk  = trk;
    result.line = line;
    result.prot = prot;
    return result;
  endfunction

  // Memory reads and writes
  always_comb begin
    trk_t rd_index;
    trk_t wr_index;
    rd_index     = trk_index(pick_rd);
    wr_index     = trk_index(pick_wr);
    rd_valid_nxt = rd_valid_r && !i_mem_rd_ready;
    rd_nxt       = rd_r;
    wr_valid_nxt = wr_valid_r && !i_mem_wr_ready;
    wr_nxt       = wr_r;
    if (rd_load && |pick_rd) begin
      rd_valid_nxt = 1'b1;
      rd_nxt       = mem_req(rd_index, i_state[rd_index].line, i_state[rd_index].prot);
    end else if (i_lkp_cmd_valid && i_lkp_cmd.mem_rd_direct) begin
      rd_valid_nxt = 1'b1;
      rd_nxt       = mem_req(i_lkp.trk, i_lkp.line, i_state[i_lkp.trk].prot);
    end
    if (wr_load && |pick_wr) begin
      wr_valid_nxt = 1'b1;
      wr_nxt       = mem_req(wr_index, i_state[wr_index].line, i_state[wr_index].prot);
    end
  end

  // Filter updates
  always_comb begin
    trk_t index;
    index         = trk_index(pick_upd);
    upd_valid_nxt = upd_valid_r && !i_upd_ready;
    upd_nxt       = upd_r;
    if (upd_load && |pick_upd) begin
      upd_valid_nxt              = 1'b1;
      upd_nxt.set                = line_set(i_state[index].upd_line);
      upd_nxt.way                = i_state[index].lock_way;
      upd_nxt.entry.tag          = line_tag(i_state[index].upd_line);
      upd_nxt.entry.presence     = i_state[index].upd_presence;
      upd_nxt.entry.owner_unique = i_state[index].upd_owner_unique;
      upd_nxt.entry.poison       = i_state[index].upd_poison;
      upd_nxt.touch              = i_state[index].upd_touch;
    end
  end

  assign o_upd_done  = (upd_valid_r && i_upd_ready) ? trk_vec_t'(1) << upd_trk_r : '0;
  assign o_cpl_taken = (cpl_valid_r && i_cpl_ready) ? trk_vec_t'(1) << cpl_r.trk : '0;

  // Turn OKAY into EXOKAY for an exclusive access that passed
  function automatic logic [RRESP_ACE_W-1:0] excl_resp(logic [RRESP_ACE_W-1:0] resp, logic exokay);
    logic [RRESP_ACE_W-1:0] result;
    result = resp;
    if (exokay && resp[1:0] == RESP_OKAY) result[1:0] = RESP_EXOKAY;
    return result;
  endfunction

  // Completions, from the queue first, else straight from a snoop result or a data beat
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    trk_t       index;
    trk_state_t beat_entry;
    index            = trk_index(pick_cpl);
    beat_entry       = i_state[i_mem_rbeat.trk];
    cpl_valid_nxt    = cpl_valid_r && !i_cpl_ready;
    cpl_nxt          = cpl_r;
    o_cpl_direct_sel = '0;
    if (cpl_load && |pick_cpl) begin
      cpl_valid_nxt    = 1'b1;
      cpl_nxt.port     = i_state[index].port;
      cpl_nxt.slot     = i_state[index].slot;
      cpl_nxt.trk      = index;
      cpl_nxt.is_write = txn_is_write(i_state[index].txn);
      cpl_nxt.has_data = i_state[index].cpl_has_data;
      cpl_nxt.resp     = excl_resp(i_state[index].cpl_resp, i_state[index].exokay);
    end else if (i_snp_cmd_valid && i_snp_cmd.cpl_direct) begin
      cpl_valid_nxt    = 1'b1;
      cpl_nxt.port     = i_state[i_snp_cmd.trk].port;
      cpl_nxt.slot     = i_state[i_snp_cmd.trk].slot;
      cpl_nxt.trk      = i_snp_cmd.trk;
      cpl_nxt.is_write = 1'b0;
      cpl_nxt.has_data = i_snp_cmd.has_data;
      cpl_nxt.resp     = i_snp_cmd.resp;
      if (i_snp_cmd.cpl_shared_dyn && i_snp_cmd.resp[1:0] == RESP_OKAY) begin
        cpl_nxt.resp[RRESP_IS_SHARED] =
            (i_snp_cmd.presence & ~port_mask(i_state[i_snp_cmd.trk].port)) != '0;
      end
      cpl_nxt.resp = excl_resp(cpl_nxt.resp, i_state[i_snp_cmd.trk].exokay);
    end else if (cpl_load && i_mem_rbeat_valid && beat_entry.cpl_on_data
                 && (!beat_entry.cpl_at_last || i_mem_rbeat.last)
                 && !(i_snp_cmd_valid && i_snp_cmd.trk == i_mem_rbeat.trk)) begin
      cpl_valid_nxt    = 1'b1;
      cpl_nxt.port     = beat_entry.port;
      cpl_nxt.slot     = beat_entry.slot;
      cpl_nxt.trk      = i_mem_rbeat.trk;
      cpl_nxt.is_write = 1'b0;
      cpl_nxt.has_data = beat_entry.cpl_has_data;
      cpl_nxt.resp     = excl_resp(beat_entry.cpl_resp, beat_entry.exokay);
      o_cpl_direct_sel = trk_vec_t'(1) << i_mem_rbeat.trk;
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snp_valid_r  <= 1'b0;
      rd_valid_r   <= 1'b0;
      wr_valid_r   <= 1'b0;
      upd_valid_r  <= 1'b0;
      cpl_valid_r  <= 1'b0;
      lbuf_clear_r <= 1'b0;
    end else begin
      snp_valid_r  <= snp_valid_nxt;
      rd_valid_r   <= rd_valid_nxt;
      wr_valid_r   <= wr_valid_nxt;
      upd_valid_r  <= upd_valid_nxt;
      cpl_valid_r  <= cpl_valid_nxt;
      lbuf_clear_r <= o_retire_valid || i_handover_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    snp_r            <= snp_nxt;
    rd_r             <= rd_nxt;
    wr_r             <= wr_nxt;
    upd_r            <= upd_nxt;
    cpl_r            <= cpl_nxt;
    lbuf_clear_trk_r <= i_handover_valid ? i_handover_trk : o_retire_trk;
    if (upd_load) upd_trk_r <= trk_index(pick_upd);
  end

  assign o_snp_valid        = snp_valid_r;
  assign o_snp              = snp_r;
  assign o_mem_rd_valid     = rd_valid_r;
  assign o_mem_rd           = rd_r;
  assign o_mem_wr_valid     = wr_valid_r;
  assign o_mem_wr           = wr_r;
  assign o_upd_valid        = upd_valid_r;
  assign o_upd              = upd_r;
  assign o_cpl_valid        = cpl_valid_r;
  assign o_cpl              = cpl_r;
  assign o_lbuf_clear_valid = lbuf_clear_r;
  assign o_lbuf_clear_trk   = lbuf_clear_trk_r;

`ifndef SYNTHESIS
  a_snp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   snp_valid_r && !i_snp_ready |=> snp_valid_r && $stable(
      snp_r
  ));
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rd_valid_r && !i_mem_rd_ready |=> rd_valid_r && $stable(
      rd_r
  ));
  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   wr_valid_r && !i_mem_wr_ready |=> wr_valid_r && $stable(
      wr_r
  ));
  a_upd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   upd_valid_r && !i_upd_ready |=> upd_valid_r && $stable(
      upd_r
  ));
  a_cpl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cpl_valid_r && !i_cpl_ready |=> cpl_valid_r && $stable(
      cpl_r
  ));
  a_upd_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   upd_valid_r |-> i_state[upd_trk_r].lock && i_state[upd_trk_r].lock_way == upd_r.way
                   && line_set(
      i_state[upd_trk_r].line
  ) == upd_r.set);
  a_one_cpl_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {|o_grant_cpl, |o_cpl_direct_sel, i_snp_cmd_valid && i_snp_cmd.cpl_direct}
  ));
  a_retire_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant_retire));
`endif

endmodule
