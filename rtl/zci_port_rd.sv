// Port read channel

module zci_port_rd
  import zci_pkg::*;
#(
    parameter int PORT = 0,
    parameter bit LITE = 1'b0,
    parameter int ID_BITS = ACE_ID_W,
    parameter int SLOTS = ACE_RD_SLOTS + DVM_CPL_SLOTS,
    parameter int CPL_SLOTS = DVM_CPL_SLOTS,
    parameter int RRESP_BITS = RRESP_ACE_W,
    localparam int SW = $clog2(SLOTS)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_init_done,
    input logic     i_enable,
    input logic     i_quar,
    input logic     i_rd_interleave_off,
    input timeout_t i_ack_timeout,
    input timeout_t i_resp_timeout,
    input logic     i_flt_room,
    input logic     i_late_flt_room,
    input logic     i_ack_flt_room,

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

    input  logic      [NUM_SLICES-1:0][LBUF_BANKS-1:0] i_note_valid,
    input  rd_note_t  [NUM_SLICES-1:0][LBUF_BANKS-1:0] i_note,
    output logic                                       o_lbr_valid,
    output lbuf_ref_t                                  o_lbr,
    input  logic                                       i_lbr_ready,
    input  logic                                       i_lbr_data_valid,
    input  data_t                                      i_lbr_data,
    input  logic                                       i_lbr_err,

    output logic     o_rdone_valid,
    output trk_ref_t o_rdone,
    output logic     o_rack_valid,
    output trk_ref_t o_rack,
    output logic     o_drained,

    output logic              o_ar_local,
    output logic              o_bar_ready,
    input  logic              i_bar_done,
    input  logic [RESP_W-1:0] i_bar_resp,

    // An ACE-Lite port takes no DVM messages
    /* verilator lint_off UNUSEDSIGNAL */
    output logic     o_dvm_valid,
    output dvm_req_t o_dvm,
    input  logic     i_dvm_ready,
    input  logic     i_dvm_done,
    output logic     o_dvm_cpl,
    /* verilator lint_on UNUSEDSIGNAL */

    // An ACE-Lite port is never snooped
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_addr_t i_snp_line,
    input  logic       i_snp_wait,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       o_snp_hold,

    output logic [3:0] o_flt_valid,
    output flt_t [3:0] o_flt
);

  localparam int LEFT_W = LEN_W + 1;
  localparam int NORMAL_SLOTS = LITE ? SLOTS : SLOTS - CPL_SLOTS;

  // New slot
  logic                   al_valid;
  logic                   al_local;
  logic                   al_held;
  logic                   al_snp_hold;
  logic                   al_keep;
  logic  [   ID_BITS-1:0] al_id;
  logic  [LINE_OFS_W-1:0] al_offset;
  logic  [    SIZE_W-1:0] al_size;
  logic  [LINE_OFS_W-1:0] al_wrap;
  logic  [    LEFT_W-1:0] al_left;
  logic  [    RESP_W-1:0] al_lresp;

  // Slot table
  logic                   free_valid;
  logic  [        SW-1:0] free_slot;
  logic                   free_next;
  logic  [     SLOTS-1:0] alloc_match;
  logic  [   ID_BITS-1:0] query_id;
  logic  [     SLOTS-1:0] query_match;
  logic  [     SLOTS-1:0] busy;
  logic                   free_go;
  logic  [        SW-1:0] free_sel;

  // Slot fields and state
  addr_t                  slot_addr       [SLOTS];
  logic  [   ID_BITS-1:0] slot_id         [SLOTS];
  txn_e                   slot_txn        [SLOTS];
  logic  [     SLOTS-1:0] slot_final;
  logic  [     SLOTS-1:0] slot_slice;
  trk_t                   slot_trk        [SLOTS];
  logic  [RRESP_BITS-1:0] slot_cresp      [SLOTS];
  logic  [     SLOTS-1:0] has_data;
  logic  [     SLOTS-1:0] local_vec;
  logic  [     SLOTS-1:0] cdone;
  logic  [     SLOTS-1:0] pending;
  logic  [     SLOTS-1:0] wait_vec;
  logic  [     SLOTS-1:0] sent;
  logic  [     SLOTS-1:0] sent_set;
  logic  [     SLOTS-1:0] delivered;
  logic  [     SLOTS-1:0] delivered_set;
  logic  [     SLOTS-1:0] split_open;
  logic                   split_busy;
  logic  [     SLOTS-1:0] held_done_set;
  logic  [     SLOTS-1:0] last_pick;

  // Presentation and R progress
  logic                   bar_pop;
  logic                   r_done;
  logic  [        SW-1:0] r_head_slot;
  logic                   piece_free;
  logic  [        SW-1:0] piece_free_slot;
  logic                   r_drop;
  logic                   racc_fire;
  logic                   hold_valid;
  logic                   hold_load;
  logic                   hold_owe;
  logic                   ack_fire;
  logic                   ack_late;
  logic  [        SW-1:0] ack_slot;
  logic                   chk_flt;
  syn_e                   chk_syn;
  logic                   queued_last;
  logic  [        SW-1:0] queued_slot;
  logic  [     SLOTS-1:0] snp_hold_vec;

  // Barrier and DVM fields, unused by an ACE-Lite port
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   al_bar;
  logic                   bar_head;
  logic  [        SW-1:0] head_slot;
  logic  [    PROT_W-1:0] slot_prot       [SLOTS];
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < SLOTS; i++) slot_slice[i] = slot_addr[i][SLICE_BIT];
  end

  // Request side
  zci_port_rd_req #(
      .PORT     (PORT),
      .LITE     (LITE),
      .ID_BITS  (ID_BITS),
      .SLOTS    (SLOTS),
      .CPL_SLOTS(CPL_SLOTS)
  ) u_req (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init_done  (i_init_done),
      .i_enable     (i_enable),
      .i_quar       (i_quar),
      .i_flt_room   (i_flt_room),
      .i_arvalid    (i_arvalid),
      .o_arready    (o_arready),
      .i_arid       (i_arid),
      .i_araddr     (i_araddr),
      .i_arlen      (i_arlen),
      .i_arsize     (i_arsize),
      .i_arburst    (i_arburst),
      .i_arlock     (i_arlock),
      .i_arprot     (i_arprot),
      .i_arqos      (i_arqos),
      .i_arsnoop    (i_arsnoop),
      .i_ardomain   (i_ardomain),
      .i_arbar      (i_arbar),
      .o_req_valid  (o_req_valid),
      .o_req        (o_req),
      .i_req_ready  (i_req_ready),
      .i_free_valid (free_valid),
      .i_free_slot  (free_slot),
      .i_free_next  (free_next),
      .i_alloc_match(alloc_match),
      .o_query_id   (query_id),
      .i_query_match(query_match),
      .i_sent       (sent),
      .i_delivered  (delivered),
      .i_free_go    (free_go),
      .i_free_sel   (free_sel),
      .o_al_valid   (al_valid),
      .o_al_local   (al_local),
      .o_al_held    (al_held),
      .o_al_snp_hold(al_snp_hold),
      .o_al_bar     (al_bar),
      .o_al_keep    (al_keep),
      .o_al_id      (al_id),
      .o_al_offset  (al_offset),
      .o_al_size    (al_size),
      .o_al_wrap    (al_wrap),
      .o_al_left    (al_left),
      .o_al_lresp   (al_lresp),
      .o_slot_addr  (slot_addr),
      .o_slot_id    (slot_id),
      .o_slot_txn   (slot_txn),
      .o_slot_prot  (slot_prot),
      .o_slot_final (slot_final),
      .o_sent_set   (sent_set),
      .o_split_open (split_open),
      .o_split_busy (split_busy),
      .o_bar_head   (bar_head),
      .o_head_slot  (head_slot),
      .i_bar_pop    (bar_pop),
      .o_dvm_cpl    (o_dvm_cpl),
      .o_ar_local   (o_ar_local),
      .o_flt_valid  (chk_flt),
      .o_flt_syn    (chk_syn)
  );

  // Slot table, completions and order
  zci_port_rd_slots #(
      .LITE      (LITE),
      .ID_BITS   (ID_BITS),
      .SLOTS     (SLOTS),
      .RRESP_BITS(RRESP_BITS)
  ) u_slots (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_quar           (i_quar),
      .i_ack_timeout    (i_ack_timeout),
      .i_al_valid       (al_valid),
      .i_al_id          (al_id),
      .i_al_local       (al_local),
      .i_al_held        (al_held),
      .i_al_snp_hold    (al_snp_hold),
      .o_free_valid     (free_valid),
      .o_free_slot      (free_slot),
      .o_free_next      (free_next),
      .o_alloc_match    (alloc_match),
      .i_query_id       (query_id),
      .o_query_match    (query_match),
      .o_busy           (busy),
      .i_slot_addr      (slot_addr),
      .i_slot_txn       (slot_txn),
      .i_slot_id        (slot_id),
      .i_cpl_valid      (i_cpl_valid),
      .i_cpl            (i_cpl),
      .i_held_done_set  (held_done_set),
      .o_trk            (slot_trk),
      .o_cresp          (slot_cresp),
      .o_has_data       (has_data),
      .o_local          (local_vec),
      .o_cdone          (cdone),
      .i_last_pick      (last_pick),
      .o_pending        (pending),
      .o_wait           (wait_vec),
      .i_sent_set       (sent_set),
      .o_sent           (sent),
      .i_delivered_set  (delivered_set),
      .o_delivered      (delivered),
      .i_done           (r_done),
      .i_done_slot      (r_head_slot),
      .i_piece_free     (piece_free),
      .i_piece_free_slot(piece_free_slot),
      .i_rack           (i_rack),
      .i_r_drop         (r_drop),
      .i_hold_owe       (hold_owe),
      .i_late_room      (i_late_flt_room),
      .i_fire_room      (i_ack_flt_room),
      .o_free_go        (free_go),
      .o_free_sel       (free_sel),
      .o_rack_valid     (o_rack_valid),
      .o_rack           (o_rack),
      .o_ack_fire       (ack_fire),
      .o_ack_late       (ack_late),
      .o_ack_slot       (ack_slot),
      .i_queued_last    (queued_last),
      .i_queued_slot    (queued_slot),
      .o_snp_hold       (snp_hold_vec)
  );

  // R engine
  zci_port_rd_engine #(
      .PORT      (PORT),
      .ID_BITS   (ID_BITS),
      .SLOTS     (SLOTS),
      .RRESP_BITS(RRESP_BITS)
  ) u_engine (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_quar             (i_quar),
      .i_rd_interleave_off(i_rd_interleave_off),
      .i_resp_timeout     (i_resp_timeout),
      .i_al_valid         (al_valid),
      .i_al_slot          (free_slot),
      .i_al_offset        (al_offset),
      .i_al_size          (al_size),
      .i_al_wrap          (al_wrap),
      .i_al_left          (al_left),
      .i_al_lresp         (al_lresp),
      .i_al_keep          (al_keep),
      .i_bar_pop          (bar_pop),
      .i_bar_slot         (head_slot),
      .i_bar_resp         (i_bar_resp),
      .i_slot_id          (slot_id),
      .i_slot_slice       (slot_slice),
      .i_slot_final       (slot_final),
      .i_local            (local_vec),
      .i_has_data         (has_data),
      .i_trk              (slot_trk),
      .i_cresp            (slot_cresp),
      .i_pending          (pending),
      .i_wait             (wait_vec),
      .i_cdone            (cdone),
      .i_sent             (sent),
      .i_split_open       (split_open),
      .i_cpl_valid        (i_cpl_valid),
      .i_cpl              (i_cpl),
      .i_note_valid       (i_note_valid),
      .i_note             (i_note),
      .o_lbr_valid        (o_lbr_valid),
      .o_lbr              (o_lbr),
      .i_lbr_ready        (i_lbr_ready),
      .i_lbr_data_valid   (i_lbr_data_valid),
      .i_lbr_data         (i_lbr_data),
      .i_lbr_err          (i_lbr_err),
      .o_rvalid           (o_rvalid),
      .i_rready           (i_rready),
      .o_rid              (o_rid),
      .o_rdata            (o_rdata),
      .o_rresp            (o_rresp),
      .o_rlast            (o_rlast),
      .o_last_pick        (last_pick),
      .o_delivered_set    (delivered_set),
      .o_done             (r_done),
      .o_head_slot        (r_head_slot),
      .o_piece_free       (piece_free),
      .o_piece_free_slot  (piece_free_slot),
      .o_r_drop           (r_drop),
      .o_rdone_valid      (o_rdone_valid),
      .o_rdone            (o_rdone),
      .o_racc_fire        (racc_fire),
      .o_hold_valid       (hold_valid),
      .o_hold_load        (hold_load),
      .o_hold_owe         (hold_owe),
      .o_last_queued      (queued_last),
      .o_last_queued_slot (queued_slot)
  );

  // Hold a snoop of a line that a local answer still covers
  // The line is compared with every slot one cycle ahead, so no path runs from
  // the snoop inputs to the snoop ready. A snoop offered for the first time while any
  // hold is active therefore waits one cycle, and a snoop that waits keeps its
  // payload, so the compare of the cycle before still applies to it.
  logic [SLOTS-1:0] snp_line_eq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snp_line_eq_r <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        snp_line_eq_r[i] <= slot_addr[i][ADDR_W-1:LINE_OFS_W] == i_snp_line;
      end
    end
  end

  assign o_snp_hold = !LITE && |snp_hold_vec && (!i_snp_wait || |(snp_hold_vec & snp_line_eq_r));

  // Keep the address of a held beat for its acceptance timeout, because its
  // slot is freed when the beat moves to the hold register
  addr_t hold_addr_r;

  always_ff @(posedge i_clk) begin
    if (hold_load) hold_addr_r <= slot_addr[r_head_slot];
  end

  // Barriers and DVM messages
  logic [   SW-1:0] dvm_head_slot;
  logic [SLOTS-1:0] dvm_done_set;
  logic             fabric_idle;

  // A read counts as done for a barrier once its last beat is taken, never
  // at its completion, which can come before its data
  assign fabric_idle = !o_req_valid && !(|(busy & sent & ~delivered & ~local_vec));

  zci_port_dvm #(
      .SLOTS(SLOTS),
      .DEPTH(NORMAL_SLOTS),
      .DVM  (!LITE)
  ) u_dvm (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_quar       (i_quar),
      .i_bar_push   (al_bar),
      .i_bar_head   (bar_head),
      .i_fabric_idle(fabric_idle),
      .o_bar_ready  (o_bar_ready),
      .i_bar_done   (i_bar_done),
      .o_bar_pop    (bar_pop),
      .i_push       (al_held && !al_bar),
      .i_push_slot  (free_slot),
      .o_head_slot  (dvm_head_slot),
      .i_head_addr  (slot_addr[dvm_head_slot]),
      .i_head_prot  (slot_prot[dvm_head_slot]),
      .o_dvm_valid  (o_dvm_valid),
      .o_dvm        (o_dvm),
      .i_dvm_ready  (i_dvm_ready),
      .i_dvm_done   (i_dvm_done),
      .o_done_set   (dvm_done_set)
  );

  always_comb begin
    held_done_set = dvm_done_set;
    if (bar_pop) held_done_set[head_slot] = 1'b1;
  end

  // Drained when no slot is open and no event to the trackers is pending
  assign o_drained = !(|busy) && !split_busy && !o_rdone_valid && !o_rack_valid;

  // Fault events: checker, RACK timeout, R acceptance timeout, late RACK
  always_comb begin
    o_flt_valid   = {ack_late, racc_fire, ack_fire, chk_flt};
    o_flt[0].code = chk_syn;
    o_flt[0].port = port_t'(PORT);
    o_flt[0].id   = id_t'(i_arid);
    o_flt[0].addr = i_araddr;
    o_flt[0].chan = CHAN_AR;
    o_flt[1].code = SYN_RACK_TIMEOUT;
    o_flt[1].port = port_t'(PORT);
    o_flt[1].id   = id_t'(slot_id[ack_slot]);
    o_flt[1].addr = slot_addr[ack_slot];
    o_flt[1].chan = CHAN_R;
    o_flt[2].code = SYN_R_ACCEPT_TIMEOUT;
    o_flt[2].port = port_t'(PORT);
    o_flt[2].id   = id_t'(o_rid);
    o_flt[2].addr = hold_valid ? hold_addr_r : slot_addr[r_head_slot];
    o_flt[2].chan = CHAN_R;

    // A late RACK belongs to a retired read, so its event names no ID or address
    o_flt[3].code = SYN_LATE_ACK;
    o_flt[3].port = port_t'(PORT);
    o_flt[3].id   = '0;
    o_flt[3].addr = '0;
    o_flt[3].chan = CHAN_R;
  end

`ifndef SYNTHESIS
  // A notice names an open slot of this port whose request is in the fabric,
  // and none comes later than the cycle after the slot's last beat was taken
  logic [SLOTS-1:0] delivered_old_r;
  logic [SLOTS-1:0] note_ok;
  logic [SLOTS-1:0] alloc_vec;

  always_comb begin
    alloc_vec = '0;
    if (al_valid) alloc_vec[free_slot] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    delivered_old_r <= delivered & ~alloc_vec;
  end

  assign note_ok = busy & sent & ~local_vec & ~delivered_old_r;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_note_check
    for (genvar b = 0; b < LBUF_BANKS; b++) begin : g_lane
      a_note_open :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       i_note_valid[s][b] && i_note[s][b].port == port_t'(PORT) |->
                       int'(i_note[s][b].slot) < SLOTS && note_ok[i_note[s][b].slot[SW-1:0]]);
    end
  end
`endif

endmodule
