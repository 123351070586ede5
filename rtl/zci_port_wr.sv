// Port write channel

module zci_port_wr
  import zci_pkg::*;
#(
    parameter int PORT = 0,
    parameter bit LITE = 1'b0,
    parameter int ID_BITS = ACE_ID_W,
    parameter int SLOTS = ACE_WR_SLOTS,
    parameter int LINES = ACE_WBUF_LINES,
    parameter int RESERVE = 1,
    localparam int SW = $clog2(SLOTS)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_init_done,
    input logic     i_enable,
    input logic     i_quar,
    input timeout_t i_ack_timeout,
    input timeout_t i_resp_timeout,
    input timeout_t i_wdata_timeout,
    input logic     i_flt_room,
    input logic     i_wdata_flt_room,
    input logic     i_late_flt_room,
    input logic     i_ack_flt_room,

    input  logic                  i_awvalid,
    output logic                  o_awready,
    input  logic  [  ID_BITS-1:0] i_awid,
    input  addr_t                 i_awaddr,
    input  logic  [    LEN_W-1:0] i_awlen,
    input  logic  [   SIZE_W-1:0] i_awsize,
    input  logic  [  BURST_W-1:0] i_awburst,
    input  logic                  i_awlock,
    input  logic  [   PROT_W-1:0] i_awprot,
    input  logic  [    QOS_W-1:0] i_awqos,
    input  logic  [AWSNOOP_W-1:0] i_awsnoop,
    input  logic  [ DOMAIN_W-1:0] i_awdomain,
    input  logic  [    BAR_W-1:0] i_awbar,

    input  logic  i_wvalid,
    output logic  o_wready,
    input  data_t i_wdata,
    input  strb_t i_wstrb,

    output logic               o_bvalid,
    input  logic               i_bready,
    output logic [ID_BITS-1:0] o_bid,
    output logic [ RESP_W-1:0] o_bresp,
    input  logic               i_wack,

    output logic o_req_valid,
    output req_t o_req,
    input  logic i_req_ready,

    input  logic               i_wbuf_rd_valid,
    input  logic  [WBUF_W-1:0] i_wbuf_rd_line,
    input  beat_t              i_wbuf_rd_beat,
    output data_t              o_wbuf_rd_data,
    output strb_t              o_wbuf_rd_strb,
    input  logic               i_wbuf_free_valid,
    input  logic  [WBUF_W-1:0] i_wbuf_free_line,

    input logic [NUM_SLICES-1:0] i_cpl_valid,
    input cpl_t [NUM_SLICES-1:0] i_cpl,

    output logic     o_bdone_valid,
    output trk_ref_t o_bdone,
    output logic     o_wack_valid,
    output trk_ref_t o_wack,

    input  line_addr_t i_snp_line,
    input  logic       i_snp_open,
    output logic       o_wpend,

    output logic     o_wcancel_valid,
    output wcancel_t o_wcancel,
    output logic     o_mu_bdone_valid,
    output wcancel_t o_mu_bdone,
    output logic     o_drained,
    output logic     o_aw_held,

    output logic               o_aw_local,
    output logic               o_bar_take,
    output logic [ID_BITS-1:0] o_bar_take_id,
    output logic               o_bar_take_sync,
    output logic               o_bar_ready,
    input  logic               i_bar_done,
    input  logic [ RESP_W-1:0] i_bar_resp,

    output logic [4:0] o_flt_valid,
    output flt_t [4:0] o_flt
);

  localparam int PAGE_W = 12;
  localparam int LIDX_W = PAGE_W - LINE_OFS_W;
  localparam int PIECE_W = 7;
  localparam int PROM_W = 3;
  localparam int PROM_CNT = 2 ** PROM_W;

  // AW as the write channel sees it
  logic                  aw_was_pending;
  logic  [  ID_BITS-1:0] aw_id;
  addr_t                 aw_addr;
  logic  [    LEN_W-1:0] aw_len;
  logic  [   SIZE_W-1:0] aw_size;
  logic  [  BURST_W-1:0] aw_burst;
  logic                  aw_lock;
  logic  [   PROT_W-1:0] aw_prot;
  logic  [    QOS_W-1:0] aw_qos;
  logic  [AWSNOOP_W-1:0] aw_snoop;
  logic  [ DOMAIN_W-1:0] aw_domain;
  logic  [    BAR_W-1:0] aw_bar;

  // Classify the AW
  txn_e                  chk_txn;
  logic                  chk_local;
  syn_e                  chk_syn;
  logic                  chk_no_wdata;
  logic  [  PIECE_W-1:0] chk_pieces;
  logic                  in_local;
  logic  [   RESP_W-1:0] in_resp;
  logic                  in_event;
  logic                  in_mu;
  logic                  in_mu_quar;
  logic                  in_bar;
  logic                  in_revisit;
  logic  [   PROM_W-1:0] in_lines;
  logic  [   LIDX_W-1:0] in_lidx0;
  logic                  alloc;

  zci_port_wr_class #(
      .LITE(LITE)
  ) u_class (
      .i_enable     (i_enable),
      .i_quar       (i_quar),
      .i_was_pending(aw_was_pending),
      .i_page_offset(aw_addr[PAGE_W-1:0]),
      .i_len        (aw_len),
      .i_size       (aw_size),
      .i_burst      (aw_burst),
      .i_lock       (aw_lock),
      .i_snoop      (aw_snoop),
      .i_domain     (aw_domain),
      .i_bar        (aw_bar),
      .o_txn        (chk_txn),
      .o_chk_local  (chk_local),
      .o_syn        (chk_syn),
      .o_no_wdata   (chk_no_wdata),
      .o_pieces     (chk_pieces),
      .o_local      (in_local),
      .o_resp       (in_resp),
      .o_event      (in_event),
      .o_mu         (in_mu),
      .o_mu_quar    (in_mu_quar),
      .o_bar        (in_bar),
      .o_revisit    (in_revisit),
      .o_lines      (in_lines),
      .o_lidx0      (in_lidx0)
  );

  assign o_aw_local = chk_local;

  // Report a barrier half when the channel takes it
  assign o_bar_take = alloc && aw_bar[0] && !i_quar;
  assign o_bar_take_id = aw_id;
  assign o_bar_take_sync = aw_bar[1];

  // Slot fields and state
  addr_t [   SLOTS-1:0]              addr_r;
  logic  [   SLOTS-1:0][ID_BITS-1:0] id_r;
  txn_e  [   SLOTS-1:0]              txn_r;
  logic  [   SLOTS-1:0][  QOS_W-1:0] qos_r;
  logic  [   SLOTS-1:0][ PROT_W-1:0] prot_r;
  logic  [   SLOTS-1:0][ RESP_W-1:0] lresp_r;
  logic  [   SLOTS-1:0][ RESP_W-1:0] cresp_r;
  trk_t  [   SLOTS-1:0]              trk_r;
  logic  [   SLOTS-1:0][PIECE_W-1:0] pieces_r;
  logic  [   SLOTS-1:0][ LIDX_W-1:0] lidx0_r;
  logic  [   SLOTS-1:0]              local_r;
  logic  [   SLOTS-1:0]              mu_r;
  logic  [   SLOTS-1:0]              bar_r;
  logic  [   SLOTS-1:0]              bar_hold;
  logic                              bar_pend_nxt;
  logic                              bar_pend;
  logic  [   SLOTS-1:0]              excl_r;
  logic  [   SLOTS-1:0]              nodata_r;
  logic  [   SLOTS-1:0]              multi_r;
  logic  [   SLOTS-1:0]              qnew_r;
  logic  [   SLOTS-1:0]              wfull_r;
  logic  [   SLOTS-1:0]              cancel_r;
  logic  [   SLOTS-1:0]              sent_r;
  logic  [   SLOTS-1:0]              sent_any_r;
  logic  [   SLOTS-1:0]              delivered_r;
  logic                              offer_taken;
  logic  [  WBUF_W-1:0]              offer_line;
  logic                              b_pop;
  logic  [      SW-1:0]              b_slot;
  logic  [      SW-1:0]              free_slot;
  logic                              free_next;
  logic  [   SLOTS-1:0]              query_match;
  logic                              pick_valid;
  logic  [      SW-1:0]              pick_slot;
  logic                              pick_take;
  logic                              free_valid_in;
  logic  [      SW-1:0]              free_slot_in;
  logic  [   SLOTS-1:0]              busy;
  logic  [   SLOTS-1:0][  SLOTS-1:0] older;
  logic  [      SW-1:0]              nf_head;

  // W data, buffer lines and their accounting
  logic                              steer_pop;
  logic                              cancel;
  logic                              wto_fire;
  logic  [      SW-1:0]              head_slot;
  logic                              head_drain;
  logic                              head_mu;
  logic  [ PIECE_W-1:0]              closed_cnt;
  logic                              room_worst;
  logic                              room_offered;
  logic  [PROM_CNT-1:0]              fits_used;
  logic  [PROM_CNT-1:0]              fits_normal;
  logic  [   LINES-1:0]              own;
  logic  [   LINES-1:0][     SW-1:0] owner;
  logic  [   LINES-1:0][ LIDX_W-1:0] line_lidx;
  logic  [   LINES-1:0]              line_start;
  logic  [   LINES-1:0]              closed;
  logic  [   LINES-1:0]              lsent;
  logic  [   LINES-1:0]              line_full;

  zci_port_wdata #(
      .LITE   (LITE),
      .SLOTS  (SLOTS),
      .LINES  (LINES),
      .RESERVE(RESERVE)
  ) u_wdata (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (i_init_done),
      .i_quar         (i_quar),
      .i_wdata_timeout(i_wdata_timeout),
      .i_flt_room     (i_wdata_flt_room),
      .i_alloc        (alloc),
      .i_push         (alloc && !chk_no_wdata),
      .i_slot         (free_slot),
      .i_drain        (in_local && !in_mu_quar),
      .i_mu           (in_mu || in_mu_quar),
      .i_off          (aw_addr[PAGE_W-1:0]),
      .i_size         (aw_size),
      .i_burst        (aw_burst),
      .i_len          (aw_len),
      .i_lines        (in_lines),
      .i_revisit      (in_revisit),
      .o_room_worst   (room_worst),
      .o_room_offered (room_offered),
      .o_fits_used    (fits_used),
      .o_fits_normal  (fits_normal),
      .i_wvalid       (i_wvalid),
      .o_wready       (o_wready),
      .i_wdata        (i_wdata),
      .i_wstrb        (i_wstrb),
      .i_rd_valid     (i_wbuf_rd_valid),
      .i_rd_line      (i_wbuf_rd_line),
      .i_rd_beat      (i_wbuf_rd_beat),
      .o_rd_data      (o_wbuf_rd_data),
      .o_rd_strb      (o_wbuf_rd_strb),
      .i_free_valid   (i_wbuf_free_valid),
      .i_free_line    (i_wbuf_free_line),
      .i_sent_valid   (offer_taken),
      .i_sent_line    (offer_line),
      .o_own          (own),
      .o_owner        (owner),
      .o_lidx         (line_lidx),
      .o_start        (line_start),
      .o_closed       (closed),
      .o_sent         (lsent),
      .o_full         (line_full),
      .o_pop          (steer_pop),
      .o_cancel       (cancel),
      .o_wto          (wto_fire),
      .o_head_slot    (head_slot),
      .o_head_drain   (head_drain),
      .o_head_mu      (head_mu),
      .o_closed_cnt   (closed_cnt)
  );

  // Request presentation
  logic normal_skip;
  logic normal_pop;
  logic mu_skip;
  logic accepted;
  logic last_piece;
  logic [SW-1:0] mf_head;

  zci_port_wr_req #(
      .PORT   (PORT),
      .LITE   (LITE),
      .ID_BITS(ID_BITS),
      .SLOTS  (SLOTS),
      .LINES  (LINES)
  ) u_req (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_normal_push(alloc && !in_local && !in_mu && !in_bar),
      .i_mu_push    (alloc && in_mu),
      .i_push_slot  (free_slot),
      .i_addr       (addr_r),
      .i_id         (id_r),
      .i_txn        (txn_r),
      .i_qos        (qos_r),
      .i_prot       (prot_r),
      .i_lidx0      (lidx0_r),
      .i_pieces     (pieces_r),
      .i_busy       (busy),
      .i_older      (older),
      .i_query_match(query_match),
      .i_local      (local_r),
      .i_mu         (mu_r),
      .i_bar        (bar_r),
      .i_excl       (excl_r),
      .i_nodata     (nodata_r),
      .i_multi      (multi_r),
      .i_wfull      (wfull_r),
      .i_cancel     (cancel_r),
      .i_sent       (sent_r),
      .i_sent_any   (sent_any_r),
      .i_delivered  (delivered_r),
      .i_hold       (bar_hold),
      .i_own        (own),
      .i_owner      (owner),
      .i_lidx       (line_lidx),
      .i_start      (line_start),
      .i_closed     (closed),
      .i_line_sent  (lsent),
      .i_full       (line_full),
      .o_normal_head(nf_head),
      .o_mu_head    (mf_head),
      .o_normal_skip(normal_skip),
      .o_normal_pop (normal_pop),
      .o_mu_skip    (mu_skip),
      .o_req_valid  (o_req_valid),
      .o_req        (o_req),
      .i_req_ready  (i_req_ready),
      .o_accepted   (accepted),
      .o_last_piece (last_piece),
      .o_sent_valid (offer_taken),
      .o_sent_line  (offer_line)
  );

  // Slot table, fields and completions
  zci_port_wr_slots #(
      .LITE   (LITE),
      .ID_BITS(ID_BITS),
      .SLOTS  (SLOTS)
  ) u_slots (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_quar        (i_quar),
      .i_alloc       (alloc),
      .i_aw_id       (aw_id),
      .i_aw_addr     (aw_addr),
      .i_aw_qos      (aw_qos),
      .i_aw_prot     (aw_prot),
      .i_aw_lock     (aw_lock),
      .i_txn         (chk_txn),
      .i_resp        (in_resp),
      .i_local       (in_local),
      .i_mu          (in_mu),
      .i_bar         (in_bar),
      .i_no_wdata    (chk_no_wdata),
      .i_pieces      (chk_pieces),
      .i_lidx0       (in_lidx0),
      .o_free_slot   (free_slot),
      .o_free_next   (free_next),
      .o_busy        (busy),
      .o_older       (older),
      .o_addr        (addr_r),
      .o_id          (id_r),
      .o_txn         (txn_r),
      .o_qos         (qos_r),
      .o_prot        (prot_r),
      .o_lresp       (lresp_r),
      .o_cresp       (cresp_r),
      .o_trk         (trk_r),
      .o_pieces      (pieces_r),
      .o_lidx0       (lidx0_r),
      .o_local       (local_r),
      .o_mu          (mu_r),
      .o_bar         (bar_r),
      .o_excl        (excl_r),
      .o_nodata      (nodata_r),
      .o_multi       (multi_r),
      .o_qnew        (qnew_r),
      .o_wfull       (wfull_r),
      .o_cancel      (cancel_r),
      .o_sent        (sent_r),
      .o_sent_any    (sent_any_r),
      .o_delivered   (delivered_r),
      .i_steer_pop   (steer_pop),
      .i_cancel_now  (cancel),
      .i_head_drain  (head_drain),
      .i_head_slot   (head_slot),
      .i_closed_cnt  (closed_cnt),
      .i_normal_head (nf_head),
      .o_query_match (query_match),
      .i_normal_skip (normal_skip),
      .i_normal_pop  (normal_pop),
      .i_mu_head     (mf_head),
      .i_mu_skip     (mu_skip),
      .i_accepted    (accepted),
      .i_last_piece  (last_piece),
      .i_req_slot    (o_req.slot[SW-1:0]),
      .i_cpl_valid   (i_cpl_valid),
      .i_cpl         (i_cpl),
      .o_pick_valid  (pick_valid),
      .o_pick_slot   (pick_slot),
      .i_pick_take   (pick_take),
      .i_b_pop       (b_pop),
      .i_b_slot      (b_slot),
      .i_free        (free_valid_in),
      .i_free_slot   (free_slot_in),
      .o_bar_pend_nxt(bar_pend_nxt),
      .o_bar_pend    (bar_pend),
      .o_bar_hold    (bar_hold),
      .o_bar_ready   (o_bar_ready),
      .i_bar_done    (i_bar_done),
      .i_bar_resp    (i_bar_resp)
  );

  // AW acceptance
  logic aw_wpend;
  logic raw_wpend;
  logic aw_held;

  zci_port_wr_aw #(
      .LITE   (LITE),
      .ID_BITS(ID_BITS)
  ) u_aw (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_done     (i_init_done),
      .i_quar          (i_quar),
      .i_awvalid       (i_awvalid),
      .o_awready       (o_awready),
      .i_awid          (i_awid),
      .i_awaddr        (i_awaddr),
      .i_awlen         (i_awlen),
      .i_awsize        (i_awsize),
      .i_awburst       (i_awburst),
      .i_awlock        (i_awlock),
      .i_awprot        (i_awprot),
      .i_awqos         (i_awqos),
      .i_awsnoop       (i_awsnoop),
      .i_awdomain      (i_awdomain),
      .i_awbar         (i_awbar),
      .o_alloc         (alloc),
      .o_aw_id         (aw_id),
      .o_aw_addr       (aw_addr),
      .o_aw_len        (aw_len),
      .o_aw_size       (aw_size),
      .o_aw_burst      (aw_burst),
      .o_aw_lock       (aw_lock),
      .o_aw_prot       (aw_prot),
      .o_aw_qos        (aw_qos),
      .o_aw_snoop      (aw_snoop),
      .o_aw_domain     (aw_domain),
      .o_aw_bar        (aw_bar),
      .o_aw_was_pending(aw_was_pending),
      .o_held          (aw_held),
      .i_free_next     (free_next),
      .i_flt_room      (i_flt_room),
      .i_lines         (in_lines),
      .i_mu            (in_mu),
      .i_bar           (in_bar),
      .i_enable        (i_enable),
      .i_room_worst    (room_worst),
      .i_room_offered  (room_offered),
      .i_fits_used     (fits_used),
      .i_fits_normal   (fits_normal),
      .i_bar_pend      (bar_pend),
      .i_bar_pend_nxt  (bar_pend_nxt),
      .i_snp_line      (i_snp_line),
      .o_wpend         (aw_wpend),
      .o_raw_wpend     (raw_wpend)
  );

  // Responses, WACK and the notices to the trackers
  logic [2:0] resp_flt_valid;
  flt_t [2:0] resp_flt;
  logic       resp_wpend;
  logic       resp_drained;

  zci_port_wr_resp #(
      .PORT   (PORT),
      .LITE   (LITE),
      .ID_BITS(ID_BITS),
      .SLOTS  (SLOTS)
  ) u_resp (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_quar          (i_quar),
      .i_ack_timeout   (i_ack_timeout),
      .i_resp_timeout  (i_resp_timeout),
      .i_pick_valid    (pick_valid),
      .i_pick_slot     (pick_slot),
      .o_pick_take     (pick_take),
      .i_addr          (addr_r),
      .i_id            (id_r),
      .i_txn           (txn_r),
      .i_lresp         (lresp_r),
      .i_cresp         (cresp_r),
      .i_trk           (trk_r),
      .i_busy          (busy),
      .i_local         (local_r),
      .i_mu            (mu_r),
      .i_bar           (bar_r),
      .i_multi         (multi_r),
      .i_cancel        (cancel_r),
      .i_delivered     (delivered_r),
      .i_qnew          (qnew_r),
      .i_cancel_now    (cancel),
      .i_head_drain    (head_drain),
      .i_head_mu       (head_mu),
      .i_head_slot     (head_slot),
      .i_awvalid       (i_awvalid),
      .i_aw_mu         (raw_wpend),
      .i_aw_line       (i_awaddr[ADDR_W-1:LINE_OFS_W]),
      .o_bvalid        (o_bvalid),
      .i_bready        (i_bready),
      .o_bid           (o_bid),
      .o_bresp         (o_bresp),
      .i_wack          (i_wack),
      .o_b_pop         (b_pop),
      .o_b_slot        (b_slot),
      .i_cpl_valid     (i_cpl_valid),
      .i_cpl           (i_cpl),
      .o_bdone_valid   (o_bdone_valid),
      .o_bdone         (o_bdone),
      .o_wack_valid    (o_wack_valid),
      .o_wack          (o_wack),
      .i_snp_line      (i_snp_line),
      .i_snp_open      (i_snp_open),
      .o_wpend         (resp_wpend),
      .o_wcancel_valid (o_wcancel_valid),
      .o_wcancel       (o_wcancel),
      .o_mu_bdone_valid(o_mu_bdone_valid),
      .o_mu_bdone      (o_mu_bdone),
      .o_drained       (resp_drained),
      .o_free_valid    (free_valid_in),
      .o_free_slot     (free_slot_in),
      .o_flt_valid     (resp_flt_valid),
      .o_flt           (resp_flt),
      .i_late_room     (i_late_flt_room),
      .i_fire_room     (i_ack_flt_room)
  );

  assign o_wpend   = resp_wpend || aw_wpend;

  // An AW still in the register keeps the port from draining
  assign o_drained = resp_drained && !aw_held;
  assign o_aw_held = aw_held;

  // Fault events: checker, WACK timeout, B acceptance timeout, W data timeout, late WACK
  always_comb begin
    o_flt_valid   = {resp_flt_valid[2], wto_fire, resp_flt_valid[1:0], alloc && in_event};
    o_flt[0].code = chk_syn;
    o_flt[0].port = port_t'(PORT);
    o_flt[0].id   = id_t'(aw_id);
    o_flt[0].addr = aw_addr;
    o_flt[0].chan = CHAN_AW;
    o_flt[1]      = resp_flt[0];
    o_flt[2]      = resp_flt[1];
    o_flt[3].code = SYN_WDATA_TIMEOUT;
    o_flt[3].port = port_t'(PORT);
    o_flt[3].id   = id_t'(id_r[head_slot]);
    o_flt[3].addr = addr_r[head_slot];
    o_flt[3].chan = CHAN_W;
    o_flt[4]      = resp_flt[2];
  end

`ifndef SYNTHESIS
  a_fabric_supported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> txn_supported(
      o_req.txn
  ) && txn_is_write(
      o_req.txn
  ));
  a_cancel_not_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cancel && !head_drain && !LITE |-> !sent_any_r[head_slot]);
`endif

endmodule
