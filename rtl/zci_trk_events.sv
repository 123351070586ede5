// Tracker events and faults

module zci_trk_events
  import zci_pkg::*;
  import zci_trk_pkg::*;
#(
    parameter int SLICE    = 0,
    parameter int TRACKERS = NUM_TRK
) (
    input logic i_clk,
    input logic i_rst_n,

    // A whole tracker state is passed in and only the fields of each event are read
    /* verilator lint_off UNUSEDSIGNAL */
    input trk_state_t                i_state[TRACKERS],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [TRACKERS-1:0] i_alloc,

    // Memory, filter and port events
    input  logic                       i_lkp_rsp_valid,
    input  trk_t                       i_lkp_rsp_trk,
    input  logic                       i_mem_rbeat_valid,
    input  mem_rbeat_t                 i_mem_rbeat,
    input  logic                       i_mem_b_valid,
    input  mem_b_t                     i_mem_b,
    input  logic                       i_wdata_done_valid,
    input  trk_t                       i_wdata_done_trk,
    input  logic       [NUM_PORTS-1:0] i_rdone_valid,
    input  trk_ref_t   [NUM_PORTS-1:0] i_rdone,
    input  logic       [NUM_PORTS-1:0] i_bdone_valid,
    input  trk_ref_t   [NUM_PORTS-1:0] i_bdone,
    input  logic       [  NUM_ACE-1:0] i_rack_valid,
    input  trk_ref_t   [  NUM_ACE-1:0] i_rack,
    input  logic       [  NUM_ACE-1:0] i_wack_valid,
    input  trk_ref_t   [  NUM_ACE-1:0] i_wack,
    output logic       [ TRACKERS-1:0] o_lkp_rsp_sel,
    output logic       [ TRACKERS-1:0] o_rbeat_sel,
    output logic       [ TRACKERS-1:0] o_mem_b_sel,
    output logic       [ TRACKERS-1:0] o_wdata_sel,
    output logic       [ TRACKERS-1:0] o_rdone_sel,
    output logic       [ TRACKERS-1:0] o_bdone_sel,
    output logic       [ TRACKERS-1:0] o_rack_sel,
    output logic       [ TRACKERS-1:0] o_wack_sel,

    // Writes of the snooped line released ahead of a snoop at its issue
    input  logic                     i_snp_issue,
    input  trk_t                     i_snp_trk,
    input  logic      [TRACKERS-1:0] i_snp_match,
    input  ace_mask_t                i_snp_record_wb,
    input  ace_mask_t                i_snp_record_wc,
    input  logic      [TRACKERS-1:0] i_holds,
    input  logic      [TRACKERS-1:0] i_bypass_done,
    input  logic      [TRACKERS-1:0] i_write_open,
    output logic      [TRACKERS-1:0] o_ahead_sel,
    output ace_mask_t                o_ahead_wb,
    output ace_mask_t                o_ahead_wc,

    // Faults
    input  flt_note_t                i_flt_lkp,
    input  flt_note_t                i_flt_snp,
    input  logic                     i_snp_rsp_valid,
    input  snp_rsp_t                 i_snp_rsp,
    output logic      [TRACKERS-1:0] o_flt_busy,
    output logic                     o_flt_valid,
    output flt_t                     o_flt,

    // Read-data notices
    input  logic     [LBUF_BANKS-1:0] i_lbuf_wr_valid,
    input  lbuf_rd_t [LBUF_BANKS-1:0] i_lbuf_wr,
    output logic     [LBUF_BANKS-1:0] o_note_valid,
    output rd_note_t [LBUF_BANKS-1:0] o_note,

    // Requesters with a snoop issued or queued and its result not yet back
    input  logic  [TRACKERS-1:0] i_snp_open,
    input  logic                 i_lkp_snoop,
    input  port_t                i_lkp_snoop_port,
    output logic  [ NUM_ACE-1:0] o_port_wait
);

  typedef logic [TRACKERS-1:0] trk_vec_t;

  // Select the tracker of each event
  always_comb begin
    o_lkp_rsp_sel = i_lkp_rsp_valid ? trk_vec_t'(1) << i_lkp_rsp_trk : '0;
    o_rbeat_sel   = i_mem_rbeat_valid ? trk_vec_t'(1) << i_mem_rbeat.trk : '0;
    o_mem_b_sel   = i_mem_b_valid ? trk_vec_t'(1) << i_mem_b.trk : '0;
    o_wdata_sel   = i_wdata_done_valid ? trk_vec_t'(1) << i_wdata_done_trk : '0;
    o_rdone_sel   = '0;
    o_bdone_sel   = '0;
    o_rack_sel    = '0;
    o_wack_sel    = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_rdone_valid[p] && i_rdone[p].slice == 1'(SLICE)) o_rdone_sel[i_rdone[p].trk] = 1'b1;
      if (i_bdone_valid[p] && i_bdone[p].slice == 1'(SLICE)) o_bdone_sel[i_bdone[p].trk] = 1'b1;
    end
    for (int p = 0; p < NUM_ACE; p++) begin
      if (i_rack_valid[p] && i_rack[p].slice == 1'(SLICE)) o_rack_sel[i_rack[p].trk] = 1'b1;
      if (i_wack_valid[p] && i_wack[p].slice == 1'(SLICE)) o_wack_sel[i_wack[p].trk] = 1'b1;
    end
  end

  // Note the write-backs of the snooped line that were released ahead of the snooping
  // tracker and whose B the port has not yet taken. A write-pending answer for such a
  // port refers to a write that is already in memory, so the tracker must not wait on it.
  // A finished bypassing write still holds the line while it waits for its predecessor,
  // and it is counted too, because it will never bypass again. A live tracker counts only
  // until its completion is taken. From then on its record stands for it, and only the
  // record is dropped at the port's B, after which the port may already have a newer write.
  ace_mask_t [TRACKERS-1:0] mu_wb_port;
  ace_mask_t [TRACKERS-1:0] mu_wc_port;

  for (genvar t = 0; t < TRACKERS; t++) begin : g_mu_port
    assign mu_wb_port[t] = (i_state[t].is_mu && i_state[t].txn != TXN_WRITE_CLEAN) ? port_mask(
        i_state[t].port
    ) : '0;
    assign mu_wc_port[t] = (i_state[t].is_mu && i_state[t].txn == TXN_WRITE_CLEAN) ? port_mask(
        i_state[t].port
    ) : '0;
  end

  always_comb begin
    trk_vec_t ahead;
    ahead = i_snp_match & (~i_holds | i_bypass_done) & i_write_open;
    o_ahead_wb = '0;
    o_ahead_wc = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (ahead[t]) begin
        o_ahead_wb = o_ahead_wb | mu_wb_port[t];
        o_ahead_wc = o_ahead_wc | mu_wc_port[t];
      end
    end
    o_ahead_wb  = o_ahead_wb | i_snp_record_wb;
    o_ahead_wc  = o_ahead_wc | i_snp_record_wc;
    o_ahead_sel = i_snp_issue ? trk_vec_t'(1) << i_snp_trk : '0;
  end

  // Fault events
  zci_trk_flt #(
      .SLICE   (SLICE),
      .TRACKERS(TRACKERS)
  ) u_flt (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_lkp            (i_flt_lkp),
      .i_snp            (i_flt_snp),
      .i_snp_rsp_valid  (i_snp_rsp_valid),
      .i_snp_rsp        (i_snp_rsp),
      .i_mem_rbeat_valid(i_mem_rbeat_valid),
      .i_mem_rbeat      (i_mem_rbeat),
      .i_mem_b_valid    (i_mem_b_valid),
      .i_mem_b          (i_mem_b),
      .i_state          (i_state),
      .o_busy           (o_flt_busy),
      .o_flt_valid      (o_flt_valid),
      .o_flt            (o_flt)
  );

  // Notices of line buffer beats written for reads
  zci_trk_note #(
      .TRACKERS(TRACKERS)
  ) u_note (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_state     (i_state),
      .i_alloc     (i_alloc),
      .i_rdone     (o_rdone_sel),
      .i_wr_valid  (i_lbuf_wr_valid),
      .i_wr        (i_lbuf_wr),
      .o_note_valid(o_note_valid),
      .o_note      (o_note)
  );

  // Requesters waiting for snoops
  logic [NUM_ACE-1:0] port_wait_r;
  logic [NUM_ACE-1:0] port_wait_nxt;

  always_comb begin
    port_wait_nxt = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (i_snp_open[t]) port_wait_nxt = port_wait_nxt | port_mask(i_state[t].port);
    end

    // Count a snoop decided in the previous cycle, which its entry does not show yet
    if (i_lkp_snoop) port_wait_nxt = port_wait_nxt | port_mask(i_lkp_snoop_port);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) port_wait_r <= '0;
    else port_wait_r <= port_wait_nxt;
  end

  assign o_port_wait = port_wait_r;

endmodule
