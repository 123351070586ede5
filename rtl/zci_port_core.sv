// Port read and write channels

module zci_port_core
  import zci_pkg::*;
#(
    parameter int PORT = 0,
    parameter bit LITE = 1'b0,
    parameter int RD_SLOTS = LITE ? LITE_RD_SLOTS : ACE_RD_SLOTS,
    parameter int WR_SLOTS = LITE ? LITE_WR_SLOTS : ACE_WR_SLOTS,
    parameter int WBUF_LINES = LITE ? LITE_WBUF_LINES : ACE_WBUF_LINES,
    parameter int CPL_SLOTS = LITE ? 0 : DVM_CPL_SLOTS,
    localparam int ID_BITS = LITE ? LITE_ID_W : ACE_ID_W,
    localparam int RRESP_BITS = LITE ? RESP_W : RRESP_ACE_W
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_init_done,
    input logic     i_enable,
    input logic     i_quar,
    input logic     i_rd_interleave_off,
    input timeout_t i_ack_timeout,
    input timeout_t i_resp_timeout,
    input timeout_t i_wdata_timeout,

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

    // ARVALID and AWVALID at the port's pins, ahead of the input registers
    input logic [1:0] i_offered,

    input  logic  i_wvalid,
    output logic  o_wready,
    input  data_t i_wdata,
    input  strb_t i_wstrb,

    output logic               o_bvalid,
    input  logic               i_bready,
    output logic [ID_BITS-1:0] o_bid,
    output logic [ RESP_W-1:0] o_bresp,
    input  logic               i_wack,

    output logic o_ar_req_valid,
    output req_t o_ar_req,
    input  logic i_ar_req_ready,
    output logic o_aw_req_valid,
    output req_t o_aw_req,
    input  logic i_aw_req_ready,

    input  logic               i_wbuf_rd_valid,
    input  logic  [WBUF_W-1:0] i_wbuf_rd_line,
    input  beat_t              i_wbuf_rd_beat,
    output data_t              o_wbuf_rd_data,
    output strb_t              o_wbuf_rd_strb,
    input  logic               i_wbuf_free_valid,
    input  logic  [WBUF_W-1:0] i_wbuf_free_line,

    input  logic      [NUM_SLICES-1:0]                 i_cpl_valid,
    input  cpl_t      [NUM_SLICES-1:0]                 i_cpl,
    output logic                                       o_lbr_valid,
    output lbuf_ref_t                                  o_lbr,
    input  logic                                       i_lbr_ready,
    input  logic                                       i_lbr_data_valid,
    input  data_t                                      i_lbr_data,
    input  logic                                       i_lbr_err,
    input  logic      [NUM_SLICES-1:0][LBUF_BANKS-1:0] i_note_valid,
    input  rd_note_t  [NUM_SLICES-1:0][LBUF_BANKS-1:0] i_note,

    output logic     o_rdone_valid,
    output trk_ref_t o_rdone,
    output logic     o_bdone_valid,
    output trk_ref_t o_bdone,
    output logic     o_rack_valid,
    output trk_ref_t o_rack,
    output logic     o_wack_valid,
    output trk_ref_t o_wack,
    output logic     o_wcancel_valid,
    output wcancel_t o_wcancel,
    output logic     o_mu_bdone_valid,
    output wcancel_t o_mu_bdone,
    output logic     o_rd_drained,
    output logic     o_wr_drained,

    output logic o_bar_ready,
    input  logic i_bar_done,

    output logic     o_dvm_valid,
    output dvm_req_t o_dvm,
    input  logic     i_dvm_ready,
    input  logic     i_dvm_done,
    output logic     o_dvm_cpl,

    input  line_addr_t i_snp_line,
    input  logic       i_snp_wait,
    output logic       o_snp_hold,
    input  line_addr_t i_open_line,
    input  logic       i_snp_open,
    output logic       o_wpend,

    // Fault queue room of the read (0 to 2), write (3 to 6) and barrier (7 and 8)
    // sources. The acceptance timeouts (2 and 5) do not wait for room, because
    // each starts a drop that lasts until the release.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [8:0] i_flt_room,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [1:0] i_late_flt_room,
    output logic [3:0] o_rd_flt_valid,
    output flt_t [3:0] o_rd_flt,
    output logic [4:0] o_wr_flt_valid,
    output flt_t [4:0] o_wr_flt,
    output logic [1:0] o_bar_flt_valid,
    output flt_t [1:0] o_bar_flt
);

  localparam int RD_TABLE_SLOTS = RD_SLOTS + CPL_SLOTS;
  localparam int RESERVE = LITE ? 0 : 1;

  timeout_t                           ack_timeout;
  logic     [        1:0]             ack_flt_room;
  logic                               ar_take;

  // Barrier pairing
  logic     [        1:0]             bar_take;
  logic     [        1:0]             bar_room;
  logic     [        1:0]             bar_side_ready;
  logic     [        1:0]             bar_side_done;
  logic     [        1:0][RESP_W-1:0] bar_side_resp;
  logic                               ar_local;
  logic                               aw_local;
  logic                               aw_bar_take;
  logic                               aw_bar_sync;
  logic     [ID_BITS-1:0]             aw_bar_id;
  logic     [        1:0]             bar_busy;
  logic                               aw_held;

  // Keep the acknowledge timers off on ACE-Lite, which has no RACK or WACK
  if (LITE) begin : g_no_ack
    assign ack_timeout  = '0;
    assign ack_flt_room = '0;
  end else begin : g_ack
    assign ack_timeout  = i_ack_timeout;
    assign ack_flt_room = {i_flt_room[4], i_flt_room[1]};
  end

  assign ar_take = i_arvalid && o_arready;

  // Take a half when its channel takes it; a quarantined port answers it alone
  assign bar_take[0] = ar_take && i_arbar[0] && !i_quar;
  assign bar_take[1] = aw_bar_take;

  // Note each channel with a request offered or in its input register. An ACE
  // port's AW register is inside the write channel, and ACE-Lite registers
  // are ahead of this module, so their heads arrive as the valids here.
  assign bar_busy[0] = i_offered[0] || i_arvalid;
  assign bar_busy[1] = i_offered[1] || i_awvalid || aw_held;

  zci_port_bar #(
      .PORT   (PORT),
      .ID_BITS(ID_BITS)
  ) u_bar (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_quar      (i_quar),
      .i_timeout   (i_ack_timeout),
      .i_take      (bar_take),
      .i_take_id   ({aw_bar_id, i_arid}),
      .i_take_sync ({aw_bar_sync, i_arbar[1]}),
      .i_take_fail ({aw_local, ar_local}),
      .o_room      (bar_room),
      .i_busy      (bar_busy),
      .i_side_ready(bar_side_ready),
      .o_side_done (bar_side_done),
      .o_side_resp (bar_side_resp),
      .o_pair_ready(o_bar_ready),
      .i_pair_done (i_bar_done),
      .o_flt_valid (o_bar_flt_valid),
      .o_flt       (o_bar_flt),
      .i_flt_room  (i_flt_room[8:7])
  );

  // Read channel
  zci_port_rd #(
      .PORT      (PORT),
      .LITE      (LITE),
      .ID_BITS   (ID_BITS),
      .SLOTS     (RD_TABLE_SLOTS),
      .CPL_SLOTS (CPL_SLOTS),
      .RRESP_BITS(RRESP_BITS)
  ) u_rd (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_init_done        (i_init_done),
      .i_enable           (i_enable),
      .i_ack_timeout      (ack_timeout),
      .i_resp_timeout     (i_resp_timeout),
      .i_flt_room         (i_flt_room[0] && bar_room[0]),
      .i_late_flt_room    (i_late_flt_room[0]),
      .i_ack_flt_room     (ack_flt_room[0]),
      .i_arvalid          (i_arvalid),
      .o_arready          (o_arready),
      .i_arid             (i_arid),
      .i_araddr           (i_araddr),
      .i_arlen            (i_arlen),
      .i_arsize           (i_arsize),
      .i_arburst          (i_arburst),
      .i_arlock           (i_arlock),
      .i_arprot           (i_arprot),
      .i_arqos            (i_arqos),
      .i_arsnoop          (i_arsnoop),
      .i_ardomain         (i_ardomain),
      .i_arbar            (i_arbar),
      .o_rvalid           (o_rvalid),
      .i_rready           (i_rready),
      .o_rid              (o_rid),
      .o_rdata            (o_rdata),
      .o_rresp            (o_rresp),
      .o_rlast            (o_rlast),
      .i_rack             (i_rack),
      .o_req_valid        (o_ar_req_valid),
      .o_req              (o_ar_req),
      .i_req_ready        (i_ar_req_ready),
      .i_cpl_valid        (i_cpl_valid),
      .i_cpl              (i_cpl),
      .o_lbr_valid        (o_lbr_valid),
      .o_lbr              (o_lbr),
      .i_lbr_ready        (i_lbr_ready),
      .i_lbr_data_valid   (i_lbr_data_valid),
      .i_lbr_data         (i_lbr_data),
      .i_lbr_err          (i_lbr_err),
      .i_note_valid       (i_note_valid),
      .i_note             (i_note),
      .i_quar             (i_quar),
      .i_rd_interleave_off(i_rd_interleave_off),
      .o_drained          (o_rd_drained),
      .o_rdone_valid      (o_rdone_valid),
      .o_rdone            (o_rdone),
      .o_rack_valid       (o_rack_valid),
      .o_rack             (o_rack),
      .o_ar_local         (ar_local),
      .o_bar_ready        (bar_side_ready[0]),
      .i_bar_done         (bar_side_done[0]),
      .i_bar_resp         (bar_side_resp[0]),
      .o_dvm_valid        (o_dvm_valid),
      .o_dvm              (o_dvm),
      .i_dvm_ready        (i_dvm_ready),
      .i_dvm_done         (i_dvm_done),
      .o_dvm_cpl          (o_dvm_cpl),
      .i_snp_line         (i_snp_line),
      .i_snp_wait         (i_snp_wait),
      .o_snp_hold         (o_snp_hold),
      .o_flt_valid        (o_rd_flt_valid),
      .o_flt              (o_rd_flt)
  );

  // Write channel
  zci_port_wr #(
      .PORT   (PORT),
      .LITE   (LITE),
      .ID_BITS(ID_BITS),
      .SLOTS  (WR_SLOTS),
      .LINES  (WBUF_LINES),
      .RESERVE(RESERVE)
  ) u_wr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (i_init_done),
      .i_enable         (i_enable),
      .i_ack_timeout    (ack_timeout),
      .i_resp_timeout   (i_resp_timeout),
      .i_quar           (i_quar),
      .i_wdata_timeout  (i_wdata_timeout),
      .i_flt_room       (i_flt_room[3] && bar_room[1]),
      .i_wdata_flt_room (i_flt_room[6]),
      .i_late_flt_room  (i_late_flt_room[1]),
      .i_ack_flt_room   (ack_flt_room[1]),
      .i_awvalid        (i_awvalid),
      .o_awready        (o_awready),
      .i_awid           (i_awid),
      .i_awaddr         (i_awaddr),
      .i_awlen          (i_awlen),
      .i_awsize         (i_awsize),
      .i_awburst        (i_awburst),
      .i_awlock         (i_awlock),
      .i_awprot         (i_awprot),
      .i_awqos          (i_awqos),
      .i_awsnoop        (i_awsnoop),
      .i_awdomain       (i_awdomain),
      .i_awbar          (i_awbar),
      .i_wvalid         (i_wvalid),
      .o_wready         (o_wready),
      .i_wdata          (i_wdata),
      .i_wstrb          (i_wstrb),
      .o_bvalid         (o_bvalid),
      .i_bready         (i_bready),
      .o_bid            (o_bid),
      .o_bresp          (o_bresp),
      .i_wack           (i_wack),
      .o_req_valid      (o_aw_req_valid),
      .o_req            (o_aw_req),
      .i_req_ready      (i_aw_req_ready),
      .i_wbuf_rd_valid  (i_wbuf_rd_valid),
      .i_wbuf_rd_line   (i_wbuf_rd_line),
      .i_wbuf_rd_beat   (i_wbuf_rd_beat),
      .o_wbuf_rd_data   (o_wbuf_rd_data),
      .o_wbuf_rd_strb   (o_wbuf_rd_strb),
      .i_wbuf_free_valid(i_wbuf_free_valid),
      .i_wbuf_free_line (i_wbuf_free_line),
      .i_cpl_valid      (i_cpl_valid),
      .i_cpl            (i_cpl),
      .o_bdone_valid    (o_bdone_valid),
      .o_bdone          (o_bdone),
      .o_wack_valid     (o_wack_valid),
      .o_wack           (o_wack),
      .i_snp_line       (i_open_line),
      .i_snp_open       (i_snp_open),
      .o_wpend          (o_wpend),
      .o_wcancel_valid  (o_wcancel_valid),
      .o_wcancel        (o_wcancel),
      .o_mu_bdone_valid (o_mu_bdone_valid),
      .o_mu_bdone       (o_mu_bdone),
      .o_drained        (o_wr_drained),
      .o_aw_held        (aw_held),
      .o_aw_local       (aw_local),
      .o_bar_take       (aw_bar_take),
      .o_bar_take_id    (aw_bar_id),
      .o_bar_take_sync  (aw_bar_sync),
      .o_bar_ready      (bar_side_ready[1]),
      .i_bar_done       (bar_side_done[1]),
      .i_bar_resp       (bar_side_resp[1]),
      .o_flt_valid      (o_wr_flt_valid),
      .o_flt            (o_wr_flt)
  );

`ifndef SYNTHESIS
  a_req_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ar_req_valid |-> o_ar_req.port == port_t'(PORT));
  a_ar_bar_from_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bar_take[0] |-> ar_take && i_arbar[0]);
  if (LITE) begin : g_lite_checks
    a_aw_bar_from_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     aw_bar_take |-> i_awvalid && o_awready && i_awbar[0]);
  end
`endif

endmodule
