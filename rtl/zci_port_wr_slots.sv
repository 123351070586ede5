// Port write slots

module zci_port_wr_slots
  import zci_pkg::*;
#(
    parameter  bit LITE    = 1'b0,
    parameter  int ID_BITS = ACE_ID_W,
    parameter  int SLOTS   = ACE_WR_SLOTS,
    localparam int SW      = $clog2(SLOTS),
    localparam int PAGE_W  = 12,
    localparam int LIDX_W  = PAGE_W - LINE_OFS_W,
    localparam int PIECE_W = 7
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_quar,

    // New slot from the classified AW
    input  logic                           i_alloc,
    input  logic  [ID_BITS-1:0]            i_aw_id,
    input  addr_t                          i_aw_addr,
    input  logic  [  QOS_W-1:0]            i_aw_qos,
    input  logic  [ PROT_W-1:0]            i_aw_prot,
    input  logic                           i_aw_lock,
    input  txn_e                           i_txn,
    input  logic  [ RESP_W-1:0]            i_resp,
    input  logic                           i_local,
    input  logic                           i_mu,
    input  logic                           i_bar,
    input  logic                           i_no_wdata,
    input  logic  [PIECE_W-1:0]            i_pieces,
    input  logic  [ LIDX_W-1:0]            i_lidx0,
    output logic  [     SW-1:0]            o_free_slot,
    output logic                           o_free_next,
    output logic  [  SLOTS-1:0]            o_busy,
    output logic  [  SLOTS-1:0][SLOTS-1:0] o_older,

    // Fields of every slot
    output addr_t [SLOTS-1:0]              o_addr,
    output logic  [SLOTS-1:0][ID_BITS-1:0] o_id,
    output txn_e  [SLOTS-1:0]              o_txn,
    output logic  [SLOTS-1:0][  QOS_W-1:0] o_qos,
    output logic  [SLOTS-1:0][ PROT_W-1:0] o_prot,
    output logic  [SLOTS-1:0][ RESP_W-1:0] o_lresp,
    output logic  [SLOTS-1:0][ RESP_W-1:0] o_cresp,
    output trk_t  [SLOTS-1:0]              o_trk,
    output logic  [SLOTS-1:0][PIECE_W-1:0] o_pieces,
    output logic  [SLOTS-1:0][ LIDX_W-1:0] o_lidx0,
    output logic  [SLOTS-1:0]              o_local,
    output logic  [SLOTS-1:0]              o_mu,
    output logic  [SLOTS-1:0]              o_bar,
    output logic  [SLOTS-1:0]              o_excl,
    output logic  [SLOTS-1:0]              o_nodata,
    output logic  [SLOTS-1:0]              o_multi,
    output logic  [SLOTS-1:0]              o_qnew,

    // Progress of every slot
    output logic [SLOTS-1:0] o_wfull,
    output logic [SLOTS-1:0] o_cancel,
    output logic [SLOTS-1:0] o_sent,
    output logic [SLOTS-1:0] o_sent_any,
    output logic [SLOTS-1:0] o_delivered,

    // W data
    input logic               i_steer_pop,
    input logic               i_cancel_now,
    input logic               i_head_drain,
    input logic [     SW-1:0] i_head_slot,
    input logic [PIECE_W-1:0] i_closed_cnt,

    // Request presentation
    input  logic [   SW-1:0] i_normal_head,
    output logic [SLOTS-1:0] o_query_match,
    input  logic             i_normal_skip,
    input  logic             i_normal_pop,
    input  logic [   SW-1:0] i_mu_head,
    input  logic             i_mu_skip,
    input  logic             i_accepted,
    input  logic             i_last_piece,
    input  logic [   SW-1:0] i_req_slot,

    // Completions
    input logic [NUM_SLICES-1:0] i_cpl_valid,
    input cpl_t [NUM_SLICES-1:0] i_cpl,

    // B order and slot release
    output logic          o_pick_valid,
    output logic [SW-1:0] o_pick_slot,
    input  logic          i_pick_take,
    input  logic          i_b_pop,
    input  logic [SW-1:0] i_b_slot,
    input  logic          i_free,
    input  logic [SW-1:0] i_free_slot,

    // Barrier AW half
    output logic              o_bar_pend_nxt,
    output logic              o_bar_pend,
    output logic [ SLOTS-1:0] o_bar_hold,
    output logic              o_bar_ready,
    input  logic              i_bar_done,
    input  logic [RESP_W-1:0] i_bar_resp
);

  addr_t [SLOTS-1:0]              addr_r;
  logic  [SLOTS-1:0][ID_BITS-1:0] id_r;
  txn_e  [SLOTS-1:0]              txn_r;
  logic  [SLOTS-1:0][  QOS_W-1:0] qos_r;
  logic  [SLOTS-1:0][ PROT_W-1:0] prot_r;
  logic  [SLOTS-1:0][ RESP_W-1:0] lresp_r;
  logic  [SLOTS-1:0][ RESP_W-1:0] cresp_r;
  trk_t  [SLOTS-1:0]              trk_r;
  logic  [SLOTS-1:0][PIECE_W-1:0] pieces_r;
  logic  [SLOTS-1:0][PIECE_W-1:0] left_r;
  logic  [SLOTS-1:0][ LIDX_W-1:0] lidx0_r;
  logic  [SLOTS-1:0]              local_r;
  logic  [SLOTS-1:0]              mu_r;
  logic  [SLOTS-1:0]              bar_r;
  logic  [SLOTS-1:0]              excl_r;
  logic  [SLOTS-1:0]              nodata_r;
  logic  [SLOTS-1:0]              multi_r;
  logic  [SLOTS-1:0]              qnew_r;
  logic  [SLOTS-1:0]              wfull_r;
  logic  [SLOTS-1:0]              queued_r;
  logic  [SLOTS-1:0]              cancel_r;
  logic  [SLOTS-1:0]              sent_r;
  logic  [SLOTS-1:0]              sent_any_r;
  logic  [SLOTS-1:0]              delivered_r;
  logic  [SLOTS-1:0]              done_set;
  logic  [SLOTS-1:0]              bar_wait;

  // Slot table
  // Checked by assertions only, because AWREADY already promised the slot
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           free_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  // Writes check same-ID order at the queue head instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [SLOTS-1:0]              alloc_match;
  /* verilator lint_on UNUSEDSIGNAL */
  // B responses start from the done bit, one cycle after completion
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           fast_unused;
  logic  [   SW-1:0]              fast_slot_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  zci_slot_table #(
      .SLOTS  (SLOTS),
      .ID_BITS(ID_BITS),
      .AGE    (!LITE)
  ) u_slots (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc       (i_alloc),
      .i_alloc_id    (i_aw_id),
      .i_alloc_done  (i_local && i_no_wdata),
      .o_free_valid  (free_valid),
      .o_free_slot   (o_free_slot),
      .o_free_next   (o_free_next),
      .o_alloc_match (alloc_match),
      .i_query_id    (id_r[i_normal_head]),
      .o_query_match (o_query_match),
      .i_done_set    (done_set),
      .o_pick_valid  (o_pick_valid),
      .o_pick_slot   (o_pick_slot),
      .i_pick_take   (i_pick_take),
      .o_fast_valid  (fast_unused),
      .o_fast_slot   (fast_slot_unused),
      .i_fast_take   (1'b0),
      .i_release     (i_pick_take),
      .i_release_slot(o_pick_slot),
      .i_free        (i_free),
      .i_free_slot   (i_free_slot),
      .o_busy        (o_busy),
      .o_older       (o_older)
  );

  // Count completions per slot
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

  // Load a new slot and follow its pieces
  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      addr_r[o_free_slot]   <= i_aw_addr;
      id_r[o_free_slot]     <= i_aw_id;
      txn_r[o_free_slot]    <= i_txn;
      qos_r[o_free_slot]    <= i_aw_qos;
      prot_r[o_free_slot]   <= i_aw_prot;
      lresp_r[o_free_slot]  <= i_resp;
      lidx0_r[o_free_slot]  <= i_lidx0;
      local_r[o_free_slot]  <= i_local;
      mu_r[o_free_slot]     <= i_mu;
      bar_r[o_free_slot]    <= i_bar;
      excl_r[o_free_slot]   <= i_aw_lock;
      nodata_r[o_free_slot] <= i_no_wdata;
      multi_r[o_free_slot]  <= !i_local && i_pieces > PIECE_W'(1);
    end
    for (int i = 0; i < SLOTS; i++) begin
      if (i_alloc && o_free_slot == SW'(i)) begin
        cresp_r[i]  <= RESP_OKAY;
        left_r[i]   <= i_local || i_bar ? '0 : i_pieces;
        pieces_r[i] <= i_pieces;
      end else begin
        cresp_r[i] <= cpl_worst[i];
        if (i_bar_done && bar_wait[i]) cresp_r[i] <= i_bar_resp;
        left_r[i] <= left_r[i] - PIECE_W'(cpl_hits[i][0]) - PIECE_W'(cpl_hits[i][1]);
        if (i_cancel_now && LITE && !i_head_drain && i_head_slot == SW'(i)) begin
          left_r[i]   <= left_r[i] - PIECE_W'(cpl_hits[i][0]) - PIECE_W'(cpl_hits[i][1]) -
                         (pieces_r[i] - i_closed_cnt);
          pieces_r[i] <= i_closed_cnt;
        end
        if (i_cancel_now && !LITE && !i_head_drain && i_head_slot == SW'(i)) left_r[i] <= '0;
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (i_cpl_valid[s] && i_cpl[s].is_write) trk_r[i_cpl[s].slot[SW-1:0]] <= i_cpl[s].trk;
    end
  end

  // Track data, presentation and B of every slot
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
      if (i_steer_pop) wfull_r[i_head_slot] <= 1'b1;
      if (i_cancel_now && !i_head_drain) cancel_r[i_head_slot] <= 1'b1;
      if (i_accepted) sent_any_r[i_req_slot] <= 1'b1;
      if (i_accepted && i_last_piece) begin
        sent_r[i_req_slot]   <= 1'b1;
        queued_r[i_req_slot] <= 1'b0;
      end
      if (i_normal_skip && i_normal_pop) queued_r[i_normal_head] <= 1'b0;
      if (i_mu_skip) queued_r[i_mu_head] <= 1'b0;
      if (i_b_pop) delivered_r[i_b_slot] <= 1'b1;
      if (i_alloc) begin
        wfull_r[o_free_slot]     <= i_no_wdata;
        queued_r[o_free_slot]    <= !i_local && !i_bar;
        cancel_r[o_free_slot]    <= 1'b0;
        sent_r[o_free_slot]      <= 1'b0;
        sent_any_r[o_free_slot]  <= 1'b0;
        delivered_r[o_free_slot] <= 1'b0;
        qnew_r[o_free_slot]      <= i_quar;
      end
    end
  end

  // A write is done when its data is in, its pieces are sent and all have completed
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      done_set[i] = o_busy[i] && wfull_r[i] && !queued_r[i] && left_r[i] == '0 && !bar_wait[i];
    end
  end

  // Barrier AW half
  // A write counts as complete once its fabric completions are in, or when
  // the port answered it. A cancelled write never needs the fabric, and a
  // write still collecting W data is not complete.
  logic [SLOTS-1:0] bar_complete;
  logic [SLOTS-1:0] free_vec;

  assign bar_complete = done_set | local_r | cancel_r;
  assign free_vec = i_free ? SLOTS'(1) << i_free_slot : '0;

  zci_port_wr_bar #(
      .SLOTS(SLOTS)
  ) u_bar (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_quar     (i_quar),
      .i_take     (i_alloc && i_bar),
      .i_take_slot(o_free_slot),
      .i_busy     (o_busy),
      .i_free     (free_vec),
      .i_complete (bar_complete),
      .o_pend_nxt (o_bar_pend_nxt),
      .o_pend     (o_bar_pend),
      .o_wait     (bar_wait),
      .o_hold     (o_bar_hold),
      .o_bar_ready(o_bar_ready),
      .i_bar_done (i_bar_done)
  );

  assign o_addr      = addr_r;
  assign o_id        = id_r;
  assign o_txn       = txn_r;
  assign o_qos       = qos_r;
  assign o_prot      = prot_r;
  assign o_lresp     = lresp_r;
  assign o_cresp     = cresp_r;
  assign o_trk       = trk_r;
  assign o_pieces    = pieces_r;
  assign o_lidx0     = lidx0_r;
  assign o_local     = local_r;
  assign o_mu        = mu_r;
  assign o_bar       = bar_r;
  assign o_excl      = excl_r;
  assign o_nodata    = nodata_r;
  assign o_multi     = multi_r;
  assign o_qnew      = qnew_r;
  assign o_wfull     = wfull_r;
  assign o_cancel    = cancel_r;
  assign o_sent      = sent_r;
  assign o_sent_any  = sent_any_r;
  assign o_delivered = delivered_r;

`ifndef SYNTHESIS
  a_alloc_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> free_valid);

  // A slot gets completions only for pieces it sent, and never more than it sent
  for (genvar i = 0; i < SLOTS; i++) begin : g_check
    a_cpl_sent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     cpl_hits[i] != '0 |-> o_busy[i] && sent_any_r[i]);
    a_cpl_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     PIECE_W'(cpl_hits[i][0]) + PIECE_W'(cpl_hits[i][1]) <= left_r[i]);
  end
`endif

endmodule
